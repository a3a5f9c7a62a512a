// RAM with one read and one write port. rdata holds the word read
// RAM_RD_LAT cycles earlier: the array read and then an output register. A
// read and a write of the same address in the same cycle return an undefined
// word. With LIP_ASAP7 an array above FLOP_BITS_MAX bits is tiled from the
// cheapest fakeregfile macro, and smaller arrays stay flops.
module lip_ram_1r1w #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  import lip_ram_pkg::*;

`ifdef LIP_ASAP7
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH-1:0] array_rdata;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) array_rdata <= mem[raddr];
    end

  end else begin : g_macros
`ifdef LIP_ASAP7

    localparam int KIND = rf_pick(WIDTH, DEPTH);
    localparam macro_t MACRO = rf_macro(KIND);
    localparam int MACRO_W = MACRO.width;
    localparam int MACRO_ADDR_W = $clog2(MACRO.depth);
    localparam int COLS = tile_cols(MACRO.width, WIDTH);
    localparam int ROWS = tile_rows(MACRO.depth, DEPTH);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_W-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] rdata_rows;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_q;

    assign wdata_wide = (COLS * MACRO_W)'(wdata);

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign wrow = ROW_W'(waddr[ADDR_W-1:MACRO_ADDR_W]);
      assign rrow = ROW_W'(raddr[ADDR_W-1:MACRO_ADDR_W]);
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign macro_raddr = MACRO_ADDR_W'(raddr);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        lip_ram_rf_tile #(
            .KIND  (KIND),
            .WIDTH (MACRO_W),
            .ADDR_W(MACRO_ADDR_W)
        ) u_tile (
            .clk  (clk),
            .we   (we && (wrow == ROW_W'(r))),
            .waddr(macro_waddr),
            .wdata(wdata_wide[c*MACRO_W+:MACRO_W]),
            .re   (re && (rrow == ROW_W'(r))),
            .raddr(macro_raddr),
            .rdata(rdata_rows[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (re) rrow_q <= rrow;
    end

    assign array_rdata = rdata_rows[rrow_q][WIDTH-1:0];

`endif
  end

  always_ff @(posedge clk) begin
    rdata <= array_rdata;
  end

endmodule
