// Output writer. Each lane queues whole blocks and burst descriptors, the
// address channel takes the lanes in turn once a burst is fully queued, and
// the data channel follows the order of the issued bursts. On flush the
// bursts already issued are completed and everything else is dropped.
module lip_out_wr
  import lip_pkg::*;
#(
    parameter int BLOCK_DEPTH = 16,
    parameter int BURST_DEPTH = 8,
    parameter int SAMPLES_PER_BLOCK = 8,
    parameter int ELEM_W = CPLX_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [1:0] block_valid,
    input logic [1:0][SAMPLES_PER_BLOCK-1:0][ELEM_W-1:0] block_data,
    input logic [1:0][SAMPLES_PER_BLOCK-1:0] block_strobe,
    input logic [1:0] burst_valid,
    input addr_t [1:0] burst_addr,
    input axi_len_t [1:0] burst_len,

    output logic [1:0][$clog2(BLOCK_DEPTH+1)-1:0] block_count,
    output logic [1:0][$clog2(BURST_DEPTH+1)-1:0] burst_count,
    output logic idle,

    lip_wr_if.src wr
);

  localparam int BLOCK_W = SAMPLES_PER_BLOCK * (ELEM_W + 1);
  localparam int ORDER_DEPTH = 4;
  localparam int ELEM_BYTES = ELEM_W / 8;
  localparam int SAMPLES_PER_BEAT = BEAT_BYTES / ELEM_BYTES;
  localparam int OUTSTANDING_W = 10;

  typedef struct packed {
    addr_t addr;
    axi_len_t len;
  } burst_t;

  typedef struct packed {
    logic lane;
    axi_len_t len;
  } order_t;

  typedef struct packed {
    logic [SAMPLES_PER_BLOCK-1:0] strobe;
    logic [SAMPLES_PER_BLOCK-1:0][ELEM_W-1:0] data;
  } block_t;

  logic [1:0] block_in_ready;
  logic [1:0] block_out_valid;
  logic [1:0] block_out_ready;
  block_t [1:0] block_out;
  logic [1:0] burst_in_ready;
  logic [1:0] burst_out_valid;
  logic [1:0] burst_out_ready;
  burst_t [1:0] burst_out;

  logic aw_pending;
  logic aw_lane;
  logic turn;
  logic pick_valid;
  logic pick_lane;
  logic order_in_ready;
  logic order_out_valid;
  logic order_out_ready;
  order_t order_out;
  axi_len_t beat;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic draining;
  block_t head;
  logic half;

  // Lane queues
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    lip_fifo #(
        .WIDTH(BLOCK_W),
        .DEPTH(BLOCK_DEPTH)
    ) u_blocks (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(block_valid[lane]),
        .in_ready(block_in_ready[lane]),
        .in_data({block_strobe[lane], block_data[lane]}),
        .out_valid(block_out_valid[lane]),
        .out_ready(block_out_ready[lane]),
        .out_data(block_out[lane]),
        .count(block_count[lane])
    );

    lip_fifo #(
        .WIDTH($bits(burst_t)),
        .DEPTH(BURST_DEPTH)
    ) u_bursts (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(burst_valid[lane]),
        .in_ready(burst_in_ready[lane]),
        .in_data({burst_addr[lane], burst_len[lane]}),
        .out_valid(burst_out_valid[lane]),
        .out_ready(burst_out_ready[lane]),
        .out_data(burst_out[lane]),
        .count(burst_count[lane])
    );
  end

  // Address channel, lanes in turn
  assign draining   = flush && !aw_pending && !order_out_valid;
  assign pick_lane  = burst_out_valid[turn] ? turn : !turn;
  assign pick_valid = |burst_out_valid && !aw_pending && !flush && order_in_ready;

  always_comb begin
    burst_out_ready = '0;
    if (draining) burst_out_ready = burst_out_valid;
    else if (pick_valid) burst_out_ready[pick_lane] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      turn <= 1'b0;
    end else if (pick_valid) begin
      aw_pending <= 1'b1;
      aw_lane <= pick_lane;
      turn <= !pick_lane;
    end else if (wr.aw_ready) begin
      aw_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      wr.aw_addr <= burst_out[pick_lane].addr;
      wr.aw_len  <= burst_out[pick_lane].len;
    end
  end

  assign wr.aw_valid = aw_pending;

  lip_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wr.aw_valid && wr.aw_ready),
      .in_ready(order_in_ready),
      .in_data({aw_lane, wr.aw_len}),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data(order_out),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Data channel, two beats per block
  assign head = block_out[order_out.lane];
  assign half = beat[0];

  always_comb begin
    wr.w_valid = order_out_valid && block_out_valid[order_out.lane];
    wr.w_last  = beat == order_out.len;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      wr.w_data[ELEM_W*s+:ELEM_W] = head.data[SAMPLES_PER_BEAT*half+s];
      wr.w_strb[ELEM_BYTES*s+:ELEM_BYTES] = {ELEM_BYTES{head.strobe[SAMPLES_PER_BEAT*half+s]}};
    end
  end

  assign order_out_ready = wr.w_valid && wr.w_ready && wr.w_last;

  always_comb begin
    block_out_ready = '0;
    if (draining) block_out_ready = block_out_valid;
    else block_out_ready[order_out.lane] = wr.w_valid && wr.w_ready && half;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (wr.w_valid && wr.w_ready) begin
      beat <= wr.w_last ? '0 : beat + axi_len_t'(1);
    end
  end

  // Bursts waiting for their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if ((wr.aw_valid && wr.aw_ready) != wr.b_valid) begin
      outstanding <= wr.b_valid ? outstanding - OUTSTANDING_W'(1) : outstanding + OUTSTANDING_W'(1);
    end
  end

  assign idle = !aw_pending && !order_out_valid && outstanding == '0 && !(|block_out_valid)
      && !(|burst_out_valid);

endmodule
