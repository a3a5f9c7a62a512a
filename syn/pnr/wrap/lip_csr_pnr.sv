// lip_csr with flat ports for the layout flow
module lip_csr_pnr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Job requests
    output logic                 job_submit,
    output job_stage_t           job_stage,
    output logic                 job_update,
    output slot_t                job_update_slot,
    output logic     [1:0]       job_abort,
    output logic                 job_resume,
    output logic                 job_step,
    output logic     [1:0]       job_release_wr,
    output logic     [1:0][31:0] job_release_val,
    output logic                 job_rec_pop,

    // Staging rows for the slot copy
    input  prm_row_idx_t job_copy_row,
    output prm_row_t     job_copy_data,
    input  logic         job_copy_busy,

    // Job results and state
    input logic                    job_submit_done,
    input logic                    job_submit_ok,
    input reason_t                 job_submit_reason,
    input slot_t                   job_submit_slot,
    input logic                    job_update_done,
    input logic                    job_update_ok,
    input reason_t                 job_update_reason,
    input logic        [1:0][31:0] job_release_pt,
    input logic        [3:0]       job_queue_count,
    input logic        [1:0]       job_chan_jobs,
    input logic                    job_active,
    input slot_t                   job_active_slot,
    input pass_t                   job_active_pass,
    input logic                    job_held,
    input logic                    job_rec_valid,
    input job_record_t             job_rec,
    input rec_count_t              job_rec_count,
    input logic                    job_done,
    input logic                    job_error,
    input logic                    job_hold_event,

    // Ingest
    output ingest_cfg_t  [1:0] ingest_cfg,
    input  ingest_stat_t [1:0] ingest_stat,
    input  ingest_evt_t  [1:0] ingest_evt,

    output logic quiesce,
    input  logic axi_idle,
    output logic irq
);

  lip_apb_if apb ();
  lip_job_if job ();
  lip_ingest_if ingest ();

  assign apb.psel = apb_psel;
  assign apb.penable = apb_penable;
  assign apb.pwrite = apb_pwrite;
  assign apb.paddr = apb_paddr;
  assign apb.pwdata = apb_pwdata;
  assign apb.pstrb = apb_pstrb;
  assign apb.pprot = apb_pprot;
  assign apb_prdata = apb.prdata;
  assign apb_pready = apb.pready;
  assign apb_pslverr = apb.pslverr;

  assign job_submit = job.submit;
  assign job_stage = job.stage;
  assign job_update = job.update;
  assign job_update_slot = job.update_slot;
  assign job_abort = job.abort;
  assign job_resume = job.resume;
  assign job_step = job.step;
  assign job_release_wr = job.release_wr;
  assign job_release_val = job.release_val;
  assign job_rec_pop = job.rec_pop;
  assign job.copy_row = job_copy_row;
  assign job_copy_data = job.copy_data;
  assign job.copy_busy = job_copy_busy;

  assign job.submit_done = job_submit_done;
  assign job.submit_ok = job_submit_ok;
  assign job.submit_reason = job_submit_reason;
  assign job.submit_slot = job_submit_slot;
  assign job.update_done = job_update_done;
  assign job.update_ok = job_update_ok;
  assign job.update_reason = job_update_reason;
  assign job.release_pt = job_release_pt;
  assign job.queue_count = job_queue_count;
  assign job.chan_jobs = job_chan_jobs;
  assign job.active = job_active;
  assign job.active_slot = job_active_slot;
  assign job.active_pass = job_active_pass;
  assign job.held = job_held;
  assign job.rec_valid = job_rec_valid;
  assign job.rec = job_rec;
  assign job.rec_count = job_rec_count;
  assign job.job_done = job_done;
  assign job.job_error = job_error;
  assign job.hold_event = job_hold_event;

  assign ingest_cfg = ingest.cfg;
  assign ingest.stat = ingest_stat;
  assign ingest.evt = ingest_evt;

  lip_csr #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_csr (
      .clk     (clk),
      .rst_n   (rst_n),
      .apb     (apb),
      .job     (job),
      .ingest  (ingest),
      .quiesce (quiesce),
      .axi_idle(axi_idle),
      .irq     (irq)
  );

endmodule
