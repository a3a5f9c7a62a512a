// Sequencer invariants, bound into lip_seq
module lip_seq_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic [UNIT_COUNT-1:0] busy,
    input logic active,
    input logic held,
    input logic [3:0] queue_count,
    input logic [QUEUE_DEPTH-1:0] slot_valid,
    input logic accept,
    input logic [3:0] rec_write_count,
    input logic [31:0] accept_distance,
    input logic rec_valid,
    input logic [3:0] rec_count
);

  logic seen_idle;
  logic [4:0] jobs;

  // All units idle at some cycle after the last start or stop
  always_ff @(posedge clk) begin
    if (!rst_n) seen_idle <= 1'b1;
    else if (start || stop) seen_idle <= 1'b0;
    else if (busy == '0) seen_idle <= 1'b1;
  end

  // Every accepted job leaves with exactly one record
  always_ff @(posedge clk) begin
    if (!rst_n) jobs <= '0;
    else jobs <= jobs + 5'(accept) - 5'(rec_write_count);
  end

  one_pass_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> seen_idle);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> busy == '0);

  start_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> active && !stop);

  stop_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> active);

  held_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> active);

  queue_count_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) == $countones(slot_valid));

  queue_count_matches_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(queue_count) == jobs);

  active_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> queue_count != 4'd0);

  accepted_not_released :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !accept_distance[31]);

  record_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= 4'(QUEUE_DEPTH));

  record_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == (rec_count != 4'd0));

endmodule

bind lip_seq lip_seq_chk u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .stop(ctl.stop),
    .busy(pass.busy),
    .active(job.active),
    .held(job.held),
    .queue_count(job.queue_count),
    .slot_valid(slot_valid),
    .accept(accept),
    .rec_write_count(rec_write_count),
    .accept_distance(job.stage.p0 - release_pt[job.stage.channel]),
    .rec_valid(job.rec_valid),
    .rec_count(job.rec_count)
);
