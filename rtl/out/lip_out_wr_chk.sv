`ifndef SYNTHESIS
// Write port rules of lip_out
module lip_out_wr_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     aw_valid,
    input logic     aw_ready,
    input addr_t    aw_addr,
    input axi_len_t aw_len,
    input logic     w_valid,
    input logic     w_ready,
    input beat_t    w_data,
    input strb_t    w_strb,
    input logic     w_last,
    input logic     b_valid,

    input logic [1:0] block_valid,
    input logic [1:0] block_in_ready,
    input logic [1:0] burst_valid,
    input logic [1:0] burst_in_ready,
    input logic       order_push,
    input logic       order_in_ready,
    input logic [9:0] outstanding
);

  // Write port
  lip_wr_chk u_port_chk (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid)
  );

  // Bursts cover whole 64-byte blocks
  a_block_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> aw_addr[5:0] == '0 && aw_len[0]);

  a_block_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((block_valid & ~block_in_ready) == '0) && ((burst_valid & ~burst_in_ready) == '0));

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_in_ready);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> outstanding != '0);

endmodule

bind lip_out_wr lip_out_wr_chk u_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .aw_valid(wr.aw_valid),
    .aw_ready(wr.aw_ready),
    .aw_addr(wr.aw_addr),
    .aw_len(wr.aw_len),
    .w_valid(wr.w_valid),
    .w_ready(wr.w_ready),
    .w_data(wr.w_data),
    .w_strb(wr.w_strb),
    .w_last(wr.w_last),
    .b_valid(wr.b_valid),
    .block_valid(block_valid),
    .block_in_ready(block_in_ready),
    .burst_valid(burst_valid),
    .burst_in_ready(burst_in_ready),
    .order_push(wr.aw_valid && wr.aw_ready),
    .order_in_ready(order_in_ready),
    .outstanding(outstanding)
);
`endif
