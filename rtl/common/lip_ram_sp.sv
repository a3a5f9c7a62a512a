// One-port RAM. rdata holds the word read RAM_RD_LAT cycles earlier (en high,
// we low): the array read and then an output register. rdata after a write
// or an idle cycle is not defined. With LIP_ASAP7 an array above
// FLOP_BITS_MAX bits is tiled from the cheapest fakeram7 macro, and smaller
// arrays stay flops.
module lip_ram_sp #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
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
      if (en && we) mem[addr] <= wdata;
      if (en && !we) array_rdata <= mem[addr];
    end

  end else begin : g_macros
`ifdef LIP_ASAP7

    localparam int KIND = sp_pick(WIDTH, DEPTH);
    localparam macro_t MACRO = sp_macro(KIND);
    localparam int MACRO_W = MACRO.width;
    localparam int MACRO_ADDR_W = $clog2(MACRO.depth);
    localparam int COLS = tile_cols(MACRO.width, WIDTH);
    localparam int ROWS = tile_rows(MACRO.depth, DEPTH);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_W-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] rdata_rows;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;

    assign wdata_wide = (COLS * MACRO_W)'(wdata);

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign row = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        lip_ram_sp_tile #(
            .KIND  (KIND),
            .WIDTH (MACRO_W),
            .ADDR_W(MACRO_ADDR_W)
        ) u_tile (
            .clk  (clk),
            .ce   (en && (row == ROW_W'(r))),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_wide[c*MACRO_W+:MACRO_W]),
            .rdata(rdata_rows[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) row_q <= row;
    end

    assign array_rdata = rdata_rows[row_q][WIDTH-1:0];

`endif
  end

  always_ff @(posedge clk) begin
    rdata <= array_rdata;
  end

endmodule
