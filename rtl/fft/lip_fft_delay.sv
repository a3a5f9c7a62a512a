// Delay line of DELAY enable ticks. Long lines use two one-port RAM banks
// that hold the even and the odd ticks, and the read runs RAM_RD_LAT ticks
// ahead of use, so the write and the read of a tick always go to different
// banks. Short lines are a flop shift register.
module lip_fft_delay
  import lip_pkg::*;
#(
    parameter int WIDTH   = 64,
    parameter int DELAY   = 8,
    parameter int RAM_MIN = 32
) (
    input  logic             clk,
    // Used by the RAM form only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    input  logic             flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             en,
    input  logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  if (DELAY < RAM_MIN) begin : g_flops

    logic [WIDTH-1:0] line[DELAY];

    always_ff @(posedge clk) begin
      if (en) begin
        line[0] <= din;
        for (int i = 1; i < DELAY; i++) line[i] <= line[i-1];
      end
    end

    assign dout = line[DELAY-1];

  end else begin : g_banks

    // The RAM part must be an odd number of ticks past the read latency
    localparam int RAM_DELAY = ((DELAY - RAM_RD_LAT) % 2 == 1) ? DELAY : DELAY - 1;
    localparam int INDEX_W = $clog2(RAM_DELAY - RAM_RD_LAT + 1);
    localparam int BANK_DEPTH = 1 << (INDEX_W - 1);

    logic [INDEX_W-1:0] wr_index;
    logic [INDEX_W-1:0] rd_index;
    logic [RAM_RD_LAT-1:0] rd_bank_line;
    logic [1:0][WIDTH-1:0] bank_rdata;
    logic [WIDTH-1:0] ram_rdata;
    logic [WIDTH-1:0] ram_out;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_index <= '0;
        rd_index <= INDEX_W'(RAM_RD_LAT - RAM_DELAY);
      end else if (en) begin
        wr_index <= wr_index + INDEX_W'(1);
        rd_index <= rd_index + INDEX_W'(1);
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic write;

      assign write = wr_index[0] == 1'(b);

      lip_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (write),
          .addr (write ? wr_index[INDEX_W-1:1] : rd_index[INDEX_W-1:1]),
          .wdata(din),
          .rdata(bank_rdata[b])
      );
    end

    always_ff @(posedge clk) begin
      rd_bank_line <= {rd_bank_line[RAM_RD_LAT-2:0], rd_index[0]};
    end

    assign ram_rdata = bank_rdata[rd_bank_line[RAM_RD_LAT-1]];

    lip_fft_rdbuf #(
        .WIDTH(WIDTH)
    ) u_rdbuf (
        .clk  (clk),
        .rst_n(rst_n),
        .flush(flush),
        .en   (en),
        .read (1'b1),
        .rdata(ram_rdata),
        .data (ram_out)
    );

    if (RAM_DELAY == DELAY) begin : g_direct
      assign dout = ram_out;
    end else begin : g_extra
      logic [WIDTH-1:0] dout_q;

      always_ff @(posedge clk) begin
        if (en) dout_q <= ram_out;
      end

      assign dout = dout_q;
    end

  end

endmodule
