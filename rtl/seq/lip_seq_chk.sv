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
    input logic [3:0] rec_count,

    // Firmware requests and the events they can meet
    input logic update,
    input slot_t update_slot,
    input slot_t active_slot,
    input logic channel,
    input logic submit,
    input logic [1:0] abort,
    input logic [1:0] release_wr,
    input logic [QUEUE_DEPTH-1:0] pend_valid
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

  // Meeting points. The hit counters count a request in the cycle of the
  // event it can meet (and an UPDATE also one cycle before and after a pass
  // start). The top-level tests read them to show that they hit the cycle
  // they aimed at, and read the cycle stamps to place a request that missed.
  // A job ends where its record is written, and a raw pass completes in the
  // cycle before its pending flag drops.
  logic own_update;
  logic job_end;
  logic own_abort;
  logic raw_end;
  logic release_any;
  logic release_before;
  logic update_before;
  logic start_before;
  logic abort_before;
  logic [QUEUE_DEPTH-1:0] pend_before;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned update_before_start_hits;
  int unsigned update_at_start_hits;
  int unsigned update_after_start_hits;
  int unsigned submit_at_end_hits;
  int unsigned submit_full_at_end_hits;
  int unsigned submit_last_free_at_end_hits;
  int unsigned abort_at_end_hits;
  int unsigned release_at_raw_end_hits;
  longint unsigned stamp;
  longint unsigned update_stamp;
  longint unsigned start_stamp;
  longint unsigned submit_stamp;
  longint unsigned end_stamp;
  longint unsigned abort_stamp;
  longint unsigned release_stamp;
  longint unsigned raw_end_stamp;
  // verilator lint_on UNUSEDSIGNAL

  assign own_update = update && active && update_slot == active_slot;
  assign job_end = rec_write_count != 4'd0 && active && !abort_before;
  assign own_abort = abort[channel] && active;
  assign raw_end = active && pend_before[active_slot] && !pend_valid[active_slot];
  assign release_any = release_wr != 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_before <= '0;
      release_before <= 1'b0;
      update_before <= 1'b0;
      start_before <= 1'b0;
      abort_before <= 1'b0;
    end else begin
      pend_before <= pend_valid;
      release_before <= release_any;
      update_before <= own_update;
      start_before <= start;
      abort_before <= own_abort;
    end
  end

  // Release writes are taken one cycle late, since raw_end shows a completion a cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_before_start_hits <= 0;
      update_at_start_hits <= 0;
      update_after_start_hits <= 0;
      submit_at_end_hits <= 0;
      submit_full_at_end_hits <= 0;
      submit_last_free_at_end_hits <= 0;
      abort_at_end_hits <= 0;
      release_at_raw_end_hits <= 0;
    end else begin
      if (update_before && start) update_before_start_hits <= update_before_start_hits + 1;
      if (own_update && start) update_at_start_hits <= update_at_start_hits + 1;
      if (own_update && start_before) update_after_start_hits <= update_after_start_hits + 1;
      if (submit && job_end) submit_at_end_hits <= submit_at_end_hits + 1;
      if (submit && job_end && queue_count == 4'(QUEUE_DEPTH))
        submit_full_at_end_hits <= submit_full_at_end_hits + 1;
      if (submit && job_end && queue_count == 4'(QUEUE_DEPTH - 1))
        submit_last_free_at_end_hits <= submit_last_free_at_end_hits + 1;
      if (own_abort && job_end) abort_at_end_hits <= abort_at_end_hits + 1;
      if (release_before && raw_end) release_at_raw_end_hits <= release_at_raw_end_hits + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp <= 0;
      update_stamp <= 0;
      start_stamp <= 0;
      submit_stamp <= 0;
      end_stamp <= 0;
      abort_stamp <= 0;
      release_stamp <= 0;
      raw_end_stamp <= 0;
    end else begin
      stamp <= stamp + 1;
      if (own_update) update_stamp <= stamp;
      if (start) start_stamp <= stamp;
      if (submit) submit_stamp <= stamp;
      if (job_end) end_stamp <= stamp;
      if (own_abort) abort_stamp <= stamp;
      if (release_before) release_stamp <= stamp;
      if (raw_end) raw_end_stamp <= stamp;
    end
  end

  update_before_start :
  cover property (@(posedge clk) disable iff (!rst_n) update_before && start);

  update_meets_start :
  cover property (@(posedge clk) disable iff (!rst_n) own_update && start);

  update_after_start :
  cover property (@(posedge clk) disable iff (!rst_n) own_update && start_before);

  submit_meets_job_end :
  cover property (@(posedge clk) disable iff (!rst_n) submit && job_end);

  submit_full_meets_job_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      submit && job_end && queue_count == 4'(QUEUE_DEPTH));

  abort_meets_job_end :
  cover property (@(posedge clk) disable iff (!rst_n) own_abort && job_end);

  release_meets_raw_end :
  cover property (@(posedge clk) disable iff (!rst_n) release_before && raw_end);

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
    .rec_count(job.rec_count),
    .update(job.update),
    .update_slot(job.update_slot),
    .active_slot(job.active_slot),
    .channel(pass.ctl.prm.channel),
    .submit(job.submit),
    .abort(job.abort),
    .release_wr(job.release_wr),
    .pend_valid(ingest.pend_valid)
);
