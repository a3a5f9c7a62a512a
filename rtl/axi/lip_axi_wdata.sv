// Write data path. Every granted AW pushes its source and length onto the
// order queue, and only the source of the burst at the head may hand over W
// beats. wlast comes from our own beat count. The output skid buffer
// registers every m_axi_w signal.
module lip_axi_wdata
  import lip_pkg::*;
#(
    parameter int ORDER_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Burst order, in AW order
    input  logic     order_push,
    input  wr_src_t  order_src,
    input  axi_len_t order_len,
    output logic     order_ready,

    // Sources
    input  logic  [WR_SRC_COUNT-1:0] src_valid,
    input  beat_t [WR_SRC_COUNT-1:0] src_data,
    input  strb_t [WR_SRC_COUNT-1:0] src_strb,
    output logic  [WR_SRC_COUNT-1:0] src_ready,

    // Master port
    output logic  m_valid,
    input  logic  m_ready,
    output beat_t m_data,
    output strb_t m_strb,
    output logic  m_last
);

  typedef struct packed {
    wr_src_t  src;
    axi_len_t len;
  } order_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } beat_entry_t;

  order_t order_head;
  logic order_valid;
  logic order_pop;
  axi_len_t beat_count;
  logic beat_last;
  logic take_valid;
  logic take;
  logic skid_ready;
  beat_entry_t take_entry;
  beat_entry_t out_entry;

  lip_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_ready),
      .in_data  ({order_src, order_len}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Head burst's source
  always_comb begin
    for (int s = 0; s < WR_SRC_COUNT; s++) begin
      src_ready[s] = order_valid && (order_head.src == wr_src_t'(s)) && skid_ready;
    end
  end

  assign take_valid = order_valid && src_valid[order_head.src];
  assign take = take_valid && skid_ready;
  assign beat_last = beat_count == order_head.len;
  assign order_pop = take && beat_last;

  assign take_entry.data = src_data[order_head.src];
  assign take_entry.strb = src_strb[order_head.src];
  assign take_entry.last = beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (take) begin
      beat_count <= beat_last ? '0 : beat_count + axi_len_t'(1);
    end
  end

  lip_skid #(
      .WIDTH($bits(beat_entry_t)),
      .RESET_OUT(1'b1)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_valid),
      .in_ready (skid_ready),
      .in_data  (take_entry),
      .out_valid(m_valid),
      .out_ready(m_ready),
      .out_data (out_entry)
  );

  assign m_data = out_entry.data;
  assign m_strb = out_entry.strb;
  assign m_last = out_entry.last;

endmodule
