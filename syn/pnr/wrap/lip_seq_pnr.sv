// lip_seq with flat ports for the layout flow
module lip_seq_pnr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Job requests
    input logic                 job_submit,
    input job_stage_t           job_stage,
    input logic                 job_update,
    input slot_t                job_update_slot,
    input logic     [1:0]       job_abort,
    input logic                 job_resume,
    input logic                 job_step,
    input logic     [1:0]       job_release_wr,
    input logic     [1:0][31:0] job_release_val,
    input logic                 job_rec_pop,

    // Staging rows for the slot copy
    output prm_row_idx_t job_copy_row,
    input  prm_row_t     job_copy_data,
    output logic         job_copy_busy,

    // Job results and state
    output logic                    job_submit_done,
    output logic                    job_submit_ok,
    output reason_t                 job_submit_reason,
    output slot_t                   job_submit_slot,
    output logic                    job_update_done,
    output logic                    job_update_ok,
    output reason_t                 job_update_reason,
    output logic        [1:0][31:0] job_release_pt,
    output logic        [3:0]       job_queue_count,
    output logic        [1:0]       job_chan_jobs,
    output logic                    job_active,
    output slot_t                   job_active_slot,
    output pass_t                   job_active_pass,
    output logic                    job_held,
    output logic                    job_rec_valid,
    output job_record_t             job_rec,
    output rec_count_t              job_rec_count,
    output logic                    job_done,
    output logic                    job_error,
    output logic                    job_hold_event,

    // Pass control
    output pass_ctl_t                  pass_ctl,
    input  logic      [UNIT_COUNT-1:0] pass_busy,

    // Job status events
    input logic        evt_slot_bad,
    input logic        evt_shift_sat,
    input logic  [1:0] evt_nonfinite,
    input logic        evt_axi_err,
    input logic        evt_axi_err_write,
    input resp_t       evt_axi_err_resp,
    input addr_t       evt_axi_err_addr,

    // Ingest
    input  ingest_cfg_t [1:0]       ingest_cfg,
    input  logic        [1:0]       ingest_done_valid,
    input  logic        [1:0][31:0] ingest_done_count,
    output logic        [1:0][31:0] ingest_release_pt
);

  lip_job_if job ();
  lip_pass_if pass ();
  lip_evt_if evt ();
  lip_ingest_if ingest ();

  assign job.submit = job_submit;
  assign job.stage = job_stage;
  assign job.update = job_update;
  assign job.update_slot = job_update_slot;
  assign job.abort = job_abort;
  assign job.resume = job_resume;
  assign job.step = job_step;
  assign job.release_wr = job_release_wr;
  assign job.release_val = job_release_val;
  assign job.rec_pop = job_rec_pop;
  assign job_copy_row = job.copy_row;
  assign job.copy_data = job_copy_data;
  assign job_copy_busy = job.copy_busy;

  assign job_submit_done = job.submit_done;
  assign job_submit_ok = job.submit_ok;
  assign job_submit_reason = job.submit_reason;
  assign job_submit_slot = job.submit_slot;
  assign job_update_done = job.update_done;
  assign job_update_ok = job.update_ok;
  assign job_update_reason = job.update_reason;
  assign job_release_pt = job.release_pt;
  assign job_queue_count = job.queue_count;
  assign job_chan_jobs = job.chan_jobs;
  assign job_active = job.active;
  assign job_active_slot = job.active_slot;
  assign job_active_pass = job.active_pass;
  assign job_held = job.held;
  assign job_rec_valid = job.rec_valid;
  assign job_rec = job.rec;
  assign job_rec_count = job.rec_count;
  assign job_done = job.job_done;
  assign job_error = job.job_error;
  assign job_hold_event = job.hold_event;

  assign pass_ctl = pass.ctl;
  assign pass.busy = pass_busy;

  assign evt.slot_bad = evt_slot_bad;
  assign evt.shift_sat = evt_shift_sat;
  assign evt.nonfinite = evt_nonfinite;
  assign evt.axi_err = evt_axi_err;
  assign evt.axi_err_write = evt_axi_err_write;
  assign evt.axi_err_resp = evt_axi_err_resp;
  assign evt.axi_err_addr = evt_axi_err_addr;

  assign ingest.cfg = ingest_cfg;
  assign ingest.done_valid = ingest_done_valid;
  assign ingest.done_count = ingest_done_count;
  assign ingest_release_pt = ingest.release_pt;

  lip_seq #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job),
      .pass  (pass),
      .evt   (evt),
      .ingest(ingest)
  );

endmodule
