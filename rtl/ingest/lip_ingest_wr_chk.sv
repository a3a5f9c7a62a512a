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

  axi_len_t w_expected[$];
  int unsigned w_beats;

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_addr[4:0] == '0);

  a_no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> 13'(aw_addr[11:0]) + 13'((32'(aw_len) + 32'd1) * BEAT_BYTES) <= 13'(PAGE_BYTES));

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

  // W beats per burst, against the AW lengths in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_expected.delete();
      w_beats <= 0;
    end else begin
      if (aw_valid && aw_ready) w_expected.push_back(aw_len);
      if (w_valid && w_ready) begin
        if (w_expected.size() == 0 && !(aw_valid && aw_ready)) begin
          $error("%m: W beat with no burst issued");
        end else begin
          if (w_last != (w_beats == 32'(w_expected[0]))) begin
            $error("%m: w_last on beat %0d of a burst of %0d", w_beats, w_expected[0] + 1);
          end
          if (w_last) begin
            void'(w_expected.pop_front());
            w_beats <= 0;
          end else begin
            w_beats <= w_beats + 1;
          end
        end
      end
    end
  end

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
