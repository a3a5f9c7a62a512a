// Cover points of the job sequencer
module lip_seq_cov (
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
    input logic activate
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

endmodule

bind lip_seq lip_seq_cov u_seq_cov (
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
    .activate(activate)
);
