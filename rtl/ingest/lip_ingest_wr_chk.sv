`ifndef SYNTHESIS
// Write port rules of one ingest channel
module lip_ingest_wr_chk
  import lip_pkg::*;
#(
    parameter int BEAT_COUNT_W = 9
) (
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

    input logic                    data_addr_state,
    input logic [BEAT_COUNT_W-1:0] beat_count,
    input logic                    track_push,
    input logic                    track_ready,
    input logic                    track_out_valid,
    input logic                    slot_done_push,
    input logic                    slot_done_ready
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

  // A data burst is requested only when all its beats are buffered
  a_burst_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_addr_state |-> 32'(beat_count) >= 32'(aw_len) + 1);

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) track_push |-> track_ready);

  a_slot_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) slot_done_push |-> slot_done_ready);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> track_out_valid);

endmodule

bind lip_ingest_wr lip_ingest_wr_chk #(
    .BEAT_COUNT_W($bits(beat_count))
) u_wr_chk (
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
    .data_addr_state(state == WRITE_DATA_ADDR),
    .beat_count(beat_count),
    .track_push(track_push),
    .track_ready(track_ready),
    .track_out_valid(track_out_valid),
    .slot_done_push(slot_done_push),
    .slot_done_ready(slot_done_ready)
);
`endif
