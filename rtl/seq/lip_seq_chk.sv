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

  // Meeting points. Each table counts a request by its distance in cycles
  // from the event, entry SPAN being the event's own cycle and lower entries
  // a request before it. The top-level tests read the tables to show that
  // they hit the cycle they aim at. A job ends where its record is written,
  // and a raw pass completes in the cycle before its pending flag drops.
  localparam int SPAN = 2;

  logic own_update;
  logic job_end;
  logic own_abort;
  logic raw_end;
  logic release_any;
  logic [QUEUE_DEPTH-1:0] pend_before;
  logic [SPAN:0] update_seen;
  logic [SPAN:0] start_seen;
  logic [SPAN:0] submit_seen;
  logic [SPAN:0] end_seen;
  logic [SPAN:0] abort_seen;
  logic [SPAN+1:0] release_seen;
  logic [SPAN:0] raw_end_seen;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned update_at_start[2*SPAN+1];
  int unsigned submit_at_end[2*SPAN+1];
  int unsigned submit_full_at_end[2*SPAN+1];
  int unsigned submit_last_free_at_end[2*SPAN+1];
  int unsigned abort_at_end[2*SPAN+1];
  int unsigned release_at_raw_end[2*SPAN+1];
  // verilator lint_on UNUSEDSIGNAL

  assign own_update = update && active && update_slot == active_slot;
  assign job_end = rec_write_count != 4'd0 && active && !(|abort_seen[1:0]);
  assign own_abort = abort[channel] && active;
  assign raw_end = active && pend_before[active_slot] && !pend_valid[active_slot];
  assign release_any = release_wr != 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_before <= '0;
      update_seen <= '0;
      start_seen <= '0;
      submit_seen <= '0;
      end_seen <= '0;
      abort_seen <= '0;
      release_seen <= '0;
      raw_end_seen <= '0;
    end else begin
      pend_before <= pend_valid;
      update_seen <= {update_seen[SPAN-1:0], own_update};
      start_seen <= {start_seen[SPAN-1:0], start};
      submit_seen <= {submit_seen[SPAN-1:0], submit};
      end_seen <= {end_seen[SPAN-1:0], job_end};
      abort_seen <= {abort_seen[SPAN-1:0], own_abort};
      release_seen <= {release_seen[SPAN:0], release_any};
      raw_end_seen <= {raw_end_seen[SPAN-1:0], raw_end};
    end
  end

  // Release writes are compared one cycle late, since raw_end shows a completion a cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_at_start <= '{default: 0};
      submit_at_end <= '{default: 0};
      submit_full_at_end <= '{default: 0};
      submit_last_free_at_end <= '{default: 0};
      abort_at_end <= '{default: 0};
      release_at_raw_end <= '{default: 0};
    end else begin
      if (own_update && start) update_at_start[SPAN] <= update_at_start[SPAN] + 1;
      if (submit && job_end) begin
        submit_at_end[SPAN] <= submit_at_end[SPAN] + 1;
        if (queue_count == 4'(QUEUE_DEPTH)) submit_full_at_end[SPAN] <= submit_full_at_end[SPAN] + 1;
        if (queue_count == 4'(QUEUE_DEPTH - 1)) submit_last_free_at_end[SPAN] <= submit_last_free_at_end[SPAN] + 1;
      end
      if (own_abort && job_end) abort_at_end[SPAN] <= abort_at_end[SPAN] + 1;
      if (release_seen[0] && raw_end) release_at_raw_end[SPAN] <= release_at_raw_end[SPAN] + 1;
      for (int d = 1; d <= SPAN; d++) begin
        if (start && update_seen[d-1]) update_at_start[SPAN-d] <= update_at_start[SPAN-d] + 1;
        if (own_update && start_seen[d-1]) update_at_start[SPAN+d] <= update_at_start[SPAN+d] + 1;
        if (job_end && submit_seen[d-1]) submit_at_end[SPAN-d] <= submit_at_end[SPAN-d] + 1;
        if (submit && end_seen[d-1]) submit_at_end[SPAN+d] <= submit_at_end[SPAN+d] + 1;
        if (job_end && abort_seen[d-1]) abort_at_end[SPAN-d] <= abort_at_end[SPAN-d] + 1;
        if (own_abort && end_seen[d-1]) abort_at_end[SPAN+d] <= abort_at_end[SPAN+d] + 1;
        if (raw_end && release_seen[d]) release_at_raw_end[SPAN-d] <= release_at_raw_end[SPAN-d] + 1;
        if (release_seen[0] && raw_end_seen[d-1]) release_at_raw_end[SPAN+d] <= release_at_raw_end[SPAN+d] + 1;
      end
    end
  end

  update_meets_start :
  cover property (@(posedge clk) disable iff (!rst_n) own_update && start);

  submit_meets_job_end :
  cover property (@(posedge clk) disable iff (!rst_n) submit && job_end);

  submit_full_meets_job_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      submit && job_end && queue_count == 4'(QUEUE_DEPTH));

  abort_meets_job_end :
  cover property (@(posedge clk) disable iff (!rst_n) own_abort && job_end);

  release_meets_raw_end :
  cover property (@(posedge clk) disable iff (!rst_n) release_seen[0] && raw_end);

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
