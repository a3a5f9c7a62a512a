// Job requests from lip_csr and their results from lip_seq
interface lip_job_if;
  import lip_pkg::*;

  // Requests, one-cycle pulses unless noted
  logic submit;
  job_stage_t stage;
  logic update;
  slot_t update_slot;
  logic [1:0] abort;
  logic resume;
  logic step;
  logic [1:0] release_wr;
  logic [1:0][31:0] release_val;
  logic rec_pop;

  // Staging rows for the copy into a queue slot, data one cycle after the row
  prm_row_idx_t copy_row;
  prm_row_t copy_data;
  logic copy_busy;

  // Results, held until the next request of the same kind
  logic submit_done;
  logic submit_ok;
  reason_t submit_reason;
  slot_t submit_slot;
  logic update_done;
  logic update_ok;
  reason_t update_reason;

  // State
  logic [1:0][31:0] release_pt;
  logic [3:0] queue_count;
  logic [1:0] chan_jobs;
  logic active;
  slot_t active_slot;
  pass_t active_pass;
  logic held;
  logic rec_valid;
  job_record_t rec;
  rec_count_t rec_count;

  // Events, one-cycle pulses
  logic job_done;
  logic job_error;
  logic hold_event;

  modport csr(
      output submit, output stage, output update, output update_slot,
      output abort, output resume, output step,
      output release_wr, output release_val, output rec_pop,
      input copy_row, output copy_data, input copy_busy,
      input submit_done, input submit_ok, input submit_reason, input submit_slot,
      input update_done, input update_ok, input update_reason,
      input release_pt, input queue_count, input chan_jobs, input active, input active_slot,
      input active_pass, input held, input rec_valid, input rec, input rec_count,
      input job_done, input job_error, input hold_event
  );
  modport seq(
      input submit, input stage, input update, input update_slot,
      input abort, input resume, input step,
      input release_wr, input release_val, input rec_pop,
      output copy_row, input copy_data, output copy_busy,
      output submit_done, output submit_ok, output submit_reason, output submit_slot,
      output update_done, output update_ok, output update_reason,
      output release_pt, output queue_count, output chan_jobs, output active, output active_slot,
      output active_pass, output held, output rec_valid, output rec, output rec_count,
      output job_done, output job_error, output hold_event
  );
endinterface
