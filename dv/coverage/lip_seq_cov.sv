// Cover points of the job sequencer
module lip_seq_cov #(
    parameter int SLOTS = 8,
    parameter int SLOT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic queue_full,
    input logic submit_full,
    input logic update_active,
    input logic start_now,
    input logic held,
    input logic hold_raw,
    input logic abort_stop,
    input logic other_queued,
    input logic removed,
    input logic error_stop,
    input logic error_end,
    input logic activate,

    // Completion records and record space
    input logic [3:0] rec_write_count,
    input logic submit_record_full,
    input logic accept,
    input logic queue_empty,

    // Slot copies and loads
    input logic update_write,
    input logic [SLOT_W-1:0] update_slot,
    input logic load_req,
    input logic load_grant,
    input logic [SLOT_W-1:0] load_slot,
    input logic first_load_req,
    input logic idle,
    input logic [SLOTS-1:0] slot_valid,
    input logic [SLOTS-1:0][SLOTS-1:0] older,
    input logic [SLOTS-1:0] slot_channel,
    input logic [SLOTS-1:0] copy_pend,
    input logic [1:0] abort,
    input logic load_abort,
    input logic copy_busy
);

  // An error job has ended and the next job has not started yet
  logic after_error;

  always_ff @(posedge clk) begin
    if (!rst_n || activate) after_error <= 1'b0;
    else if (error_end) after_error <= 1'b1;
  end

  seq_queue_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  seq_submit_queue_full: cover property (@(posedge clk) disable iff (!rst_n) submit_full);
  seq_update_in_pass: cover property (@(posedge clk) disable iff (!rst_n) update_active && running);
  seq_update_in_hold: cover property (@(posedge clk) disable iff (!rst_n) update_active && held);
  seq_update_at_start: cover property (@(posedge clk) disable iff (!rst_n) update_active && start_now);
  seq_hold_after_raw: cover property (@(posedge clk) disable iff (!rst_n) hold_raw);
  seq_abort_in_pass: cover property (@(posedge clk) disable iff (!rst_n) abort_stop && running);
  seq_abort_other_queued: cover property (@(posedge clk) disable iff (!rst_n) abort_stop && other_queued);
  seq_abort_removes_queued: cover property (@(posedge clk) disable iff (!rst_n) removed);
  seq_error_in_pass: cover property (@(posedge clk) disable iff (!rst_n) error_stop && running);
  seq_error_next_job: cover property (@(posedge clk) disable iff (!rst_n) activate && after_error);
  seq_reset_in_pass: cover property (@(posedge clk) !rst_n && running);

  // ABORT of the oldest job's channel when its first load could be granted
  logic first_load_abort;

  always_comb begin
    first_load_abort = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      logic oldest;
      oldest = slot_valid[i];
      for (int j = 0; j < SLOTS; j++) if (slot_valid[j] && older[j][i]) oldest = 1'b0;
      if (idle && oldest && !copy_pend[i] && abort[slot_channel[i]]) first_load_abort = 1'b1;
    end
  end

  // Cycles counted from the end of reset, and from the last load grant
  logic [1:0] since_reset;
  logic update_before;
  logic [SLOT_W-1:0] update_slot_before;
  logic load_req_before;
  logic grant_before;
  logic [SLOT_W-1:0] grant_slot_before;
  logic first_load;
  logic [4:0] load_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
      update_before <= 1'b0;
      update_slot_before <= '0;
      load_req_before <= 1'b0;
      grant_before <= 1'b0;
      grant_slot_before <= '0;
      first_load <= 1'b0;
      load_age <= '0;
    end else begin
      if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
      update_before <= update_write;
      update_slot_before <= update_slot;
      load_req_before <= load_req;
      grant_before <= load_grant;
      grant_slot_before <= load_slot;
      if (load_age != 5'h1f) load_age <= load_age + 5'd1;
      if (load_grant) begin
        first_load <= first_load_req;
        load_age <= 5'd1;
      end
    end
  end

  // Nine records in one cycle: the ended job, seven removed and the new one
  seq_nine_records: cover property (@(posedge clk) disable iff (!rst_n)
      rec_write_count == 4'(SLOTS + 1));
  seq_submit_record_full: cover property (@(posedge clk) disable iff (!rst_n) submit_record_full);
  seq_submit_empty_queue: cover property (@(posedge clk) disable iff (!rst_n) accept && queue_empty);

  // The CMD write is the first access after reset, in the first cycle
  seq_submit_after_reset: cover property (@(posedge clk) disable iff (!rst_n)
      accept && since_reset == 2'd1);

  // UPDATE of the job whose load is asked for in the next cycle, granted in
  // the same cycle, or granted in the cycle before
  seq_update_before_load: cover property (@(posedge clk) disable iff (!rst_n)
      update_before && load_req && !load_req_before && update_slot_before == load_slot);
  seq_update_at_grant: cover property (@(posedge clk) disable iff (!rst_n)
      update_write && load_grant && update_slot == load_slot);
  seq_update_after_grant: cover property (@(posedge clk) disable iff (!rst_n)
      update_write && grant_before && update_slot == grant_slot_before);

  // ABORT of the channel in the cycle a first load would be granted, which
  // removes the job before any grant, and in each cycle after the grant G
  // up to G + 28
  seq_abort_first_load_request: cover property (@(posedge clk) disable iff (!rst_n)
      first_load_abort);
  seq_abort_first_load_01: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd1 && load_abort);
  seq_abort_first_load_02: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd2 && load_abort);
  seq_abort_first_load_03: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd3 && load_abort);
  seq_abort_first_load_04: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd4 && load_abort);
  seq_abort_first_load_05: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd5 && load_abort);
  seq_abort_first_load_06: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd6 && load_abort);
  seq_abort_first_load_07: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd7 && load_abort);
  seq_abort_first_load_08: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd8 && load_abort);
  seq_abort_first_load_09: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd9 && load_abort);
  seq_abort_first_load_10: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd10 && load_abort);
  seq_abort_first_load_11: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd11 && load_abort);
  seq_abort_first_load_12: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd12 && load_abort);
  seq_abort_first_load_13: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd13 && load_abort);
  seq_abort_first_load_14: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd14 && load_abort);
  seq_abort_first_load_15: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd15 && load_abort);
  seq_abort_first_load_16: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd16 && load_abort);
  seq_abort_first_load_17: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd17 && load_abort);
  seq_abort_first_load_18: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd18 && load_abort);
  seq_abort_first_load_19: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd19 && load_abort);
  seq_abort_first_load_20: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd20 && load_abort);
  seq_abort_first_load_21: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd21 && load_abort);
  seq_abort_first_load_22: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd22 && load_abort);
  seq_abort_first_load_23: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd23 && load_abort);
  seq_abort_first_load_24: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd24 && load_abort);
  seq_abort_first_load_25: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd25 && load_abort);
  seq_abort_first_load_26: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd26 && load_abort);
  seq_abort_first_load_27: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd27 && load_abort);
  seq_abort_first_load_28: cover property (@(posedge clk) disable iff (!rst_n)
      first_load && load_age == 5'd28 && load_abort);

  seq_reset_in_copy: cover property (@(posedge clk) !rst_n && copy_busy);

endmodule

bind lip_seq lip_seq_cov #(
    .SLOTS(QUEUE_DEPTH),
    .SLOT_W($clog2(QUEUE_DEPTH))
) u_seq_cov (
    .clk(clk),
    .rst_n(rst_n),
    .running(state == ST_RUN),
    .queue_full(&slot_valid),
    .submit_full(job.submit && submit_reason == RSN_QUEUE_FULL),
    .update_active(update_write && job.update_slot == active_slot && state != ST_IDLE),
    .start_now(start_now),
    .held(state == ST_HOLD),
    .hold_raw(hold_now && raw_complete && ctl.prm.hold_raw),
    .abort_stop(stop_now && abort_active),
    .other_queued(job.chan_jobs[!active_channel]),
    .removed(|remove),
    .error_stop(stop_now && axi_err_q),
    .error_end(end_now && state == ST_STOP && (job_status_d.read_err || job_status_d.write_err)),
    .activate(activate),
    .rec_write_count(rec_write_count),
    .submit_record_full(job.submit && submit_reason == RSN_RECORD_FULL),
    .accept(accept),
    .queue_empty(slot_valid == '0),
    .update_write(update_write),
    .update_slot(job.update_slot),
    .load_req(load_req),
    .load_grant(load_grant),
    .load_slot(load_slot),
    .first_load_req(load_req && state == ST_IDLE),
    .idle(state == ST_IDLE),
    .slot_valid(slot_valid),
    .older(older),
    .slot_channel(slot_channel),
    .copy_pend(copy_pend),
    .abort(job.abort),
    .load_abort(state != ST_IDLE ? job.abort[active_channel] : job.abort[slot_channel[load_slot]]),
    .copy_busy(job.copy_busy)
);
