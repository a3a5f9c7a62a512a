`ifndef SYNTHESIS
// Write port rules of one CS ingest channel
module lip_ingest_cs_wr_chk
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

    input logic aw_fire,
    input logic w_in_ready,
    input logic track_in_ready,
    input logic track_out_valid,
    input logic done_push,
    input logic done_ready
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

  // Every write is one beat with at least one lane strobed
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_len == '0);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_last);

  a_lanes_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_strb != '0);

  a_lane_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid |-> (w_strb[7:0] == '0 || w_strb[7:0] == '1) && (w_strb[15:8] == '0 || w_strb[15:8]
      == '1) && (w_strb[23:16] == '0 || w_strb[23:16] == '1) && (w_strb[31:24] == '0 || w_strb[31:24]
      == '1));

  // Room for every write and response
  a_queues_have_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> w_in_ready && track_in_ready);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> track_out_valid);

  a_group_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_ready);

endmodule

bind lip_ingest_cs_wr lip_ingest_cs_wr_chk u_cs_wr_chk (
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
    .aw_fire(aw_fire),
    .w_in_ready(w_in_ready),
    .track_in_ready(track_in_ready),
    .track_out_valid(track_out_valid),
    .done_push(done_push),
    .done_ready(done_ready)
);
`endif
