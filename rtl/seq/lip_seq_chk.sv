`ifndef SYNTHESIS
// Sequencer invariants, bound into lip_seq
module lip_seq_chk
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD
) (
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
    input logic accept_behind,
    input logic rec_valid,
    input logic [3:0] rec_count,

    // Job bookkeeping
    input slot_t alloc_slot,
    input logic [15:0] stage_tag,
    input logic stage_channel,
    input logic [1:0] abort,
    input logic step,
    input logic axi_err,
    input pass_t ctl_pass,
    input slot_t ctl_slot,
    input logic [15:0] prm_tag,
    input logic prm_channel,
    input logic [31:0] prm_p0,
    input log2n_t prm_log2_np,
    input slot_t active_slot,
    input job_record_t [QUEUE_DEPTH-1:0] rec_write,
    input logic [1:0] done_valid,
    input logic [1:0][31:0] done_count,

    // Firmware requests and the events they can meet
    input logic update,
    input slot_t update_slot,
    input logic submit,
    input logic [1:0] release_wr,
    input logic [QUEUE_DEPTH-1:0] pend_valid
);

  localparam pass_t FIRST_PASS = (BUILD == BUILD_CS) ? PASS_T : PASS_R;
  localparam pass_t LAST_PASS = (BUILD == BUILD_CS) ? PASS_S3 : PASS_D;
  localparam int GAP_BOUND = 4;

  function automatic pass_t program_next(pass_t current);
    unique case (current)
      PASS_NONE: return FIRST_PASS;
      PASS_R:  return PASS_A;
      PASS_A:  return PASS_W;
      PASS_W:  return PASS_B;
      PASS_B:  return PASS_C;
      PASS_C:  return PASS_D;
      PASS_T:  return PASS_S1;
      PASS_S1: return PASS_S2;
      PASS_S2: return PASS_S3;
      default: return PASS_NONE;
    endcase
  endfunction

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
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !accept_behind);

  record_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= 4'(QUEUE_DEPTH));

  record_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == (rec_count != 4'd0));


  // Every queued job, as seen at the request and pass control ports
  typedef struct packed {
    logic live;
    logic [15:0] tag;
    logic channel;
    logic [31:0] order;
    logic activated;
    logic started;
    pass_t last_pass;
    logic abort_seen;
    logic abort_early;
    logic err_seen;
    logic stopped;
  } job_model_t;

  job_model_t model[QUEUE_DEPTH];
  job_model_t model_d[QUEUE_DEPTH];
  logic [31:0] order_next;
  logic axi_err_q;
  logic accept_free;
  logic records_ok;
  logic start_ok;
  logic order_ok;
  logic [4:0] live_count;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) model_d[i] = model[i];
    accept_free = 1'b1;
    records_ok = 1'b1;
    start_ok = 1'b1;
    order_ok = 1'b1;

    // SUBMIT acts before ABORT within a cycle
    if (accept) begin
      accept_free = !model[alloc_slot].live;
      model_d[alloc_slot] = '0;
      model_d[alloc_slot].live = 1'b1;
      model_d[alloc_slot].tag = stage_tag;
      model_d[alloc_slot].channel = stage_channel;
      model_d[alloc_slot].order = order_next;
    end

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (model_d[i].live && active && active_slot == slot_t'(i)) begin
        model_d[i].activated = 1'b1;
        if (axi_err_q) model_d[i].err_seen = 1'b1;
        if (stop) model_d[i].stopped = 1'b1;
      end
    end

    // Pass starts in program order and in submission order
    if (start) begin
      start_ok = model_d[ctl_slot].live && prm_tag == model_d[ctl_slot].tag &&
          ctl_pass == program_next(model_d[ctl_slot].last_pass) &&
          !model_d[ctl_slot].abort_seen && !model_d[ctl_slot].stopped;
      if (!model_d[ctl_slot].started) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (model_d[j].live && model_d[j].order < model_d[ctl_slot].order &&
              !(model_d[j].started || model_d[j].abort_seen || model_d[j].err_seen))
            order_ok = 1'b0;
        end
      end
      model_d[ctl_slot].started = 1'b1;
      model_d[ctl_slot].last_pass = ctl_pass;
    end

    // One record per job that leaves, with a status its history allows
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (k < int'(rec_write_count)) begin
        if (!model_d[rec_write[k].slot].live ||
            rec_write[k].tag != model_d[rec_write[k].slot].tag ||
            rec_write[k].channel != model_d[rec_write[k].slot].channel)
          records_ok = 1'b0;
        if (!rec_write[k].status.aborted && !rec_write[k].status.read_err &&
            !rec_write[k].status.write_err && model_d[rec_write[k].slot].last_pass != LAST_PASS)
          records_ok = 1'b0;
        if (rec_write[k].status.aborted && !model_d[rec_write[k].slot].abort_seen &&
            !abort[model_d[rec_write[k].slot].channel])
          records_ok = 1'b0;
        if (model_d[rec_write[k].slot].abort_early && !rec_write[k].status.aborted)
          records_ok = 1'b0;
        if ((rec_write[k].status.read_err || rec_write[k].status.write_err) &&
            !model_d[rec_write[k].slot].err_seen)
          records_ok = 1'b0;
        if (!model_d[rec_write[k].slot].activated && !rec_write[k].status.aborted)
          records_ok = 1'b0;
        model_d[rec_write[k].slot].live = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) model[i] <= '0;
      order_next <= '0;
      axi_err_q <= 1'b0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        model[i] <= model_d[i];
        if (model_d[i].live && abort[model_d[i].channel]) begin
          model[i].abort_seen <= 1'b1;
          if (model_d[i].last_pass != LAST_PASS && !model_d[i].err_seen && !model_d[i].stopped)
            model[i].abort_early <= 1'b1;
        end
      end
      if (accept) order_next <= order_next + 32'd1;
      axi_err_q <= axi_err;
    end
  end

  always_comb begin
    live_count = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) live_count = live_count + 5'(model[i].live);
  end

  // Pass progress. The gap counts cycles in which a job waits, every unit is
  // idle and nothing holds the sequencer or removes jobs.
  logic [3:0] gap;
  logic raw_wait;
  logic raw_wait_q;
  logic step_q;
  logic [1:0] abort_q;
  logic [31:0] seg_last;

  assign seg_last = prm_p0 + (32'd1 << prm_log2_np) - 32'd1;
  assign raw_wait = ctl_pass == FIRST_PASS && !(done_valid[prm_channel] &&
      (done_count[prm_channel] - seg_last < 32'h8000_0000));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap <= '0;
      raw_wait_q <= 1'b0;
      step_q <= 1'b0;
      abort_q <= '0;
    end else begin
      raw_wait_q <= raw_wait;
      step_q <= step;
      abort_q <= abort;
      if (start || stop || raw_wait || raw_wait_q || step || step_q || held || abort != '0 ||
          abort_q != '0 || queue_count == 4'd0 || busy != '0)
        gap <= '0;
      else if (gap != 4'hf) gap <= gap + 4'd1;
    end
  end

  slot_free_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> accept_free)
  else $error("%m: slot %0d reused before its job's record", alloc_slot);

  queue_count_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(queue_count) == live_count)
  else $error("%m: %0d jobs queued, %0d expected", queue_count, live_count);

  record_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) records_ok)
  else $error("%m: record without its job, twice, or with a status its job cannot have");

  pass_in_program_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_ok)
  else $error("%m: pass %0d of slot %0d out of program order", ctl_pass, ctl_slot);

  job_in_submission_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> order_ok)
  else $error("%m: slot %0d started ahead of an older job", ctl_slot);

  next_pass_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gap <= 4'(GAP_BOUND))
  else $error("%m: no pass start %0d cycles after the last one ended", gap);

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
  assign own_abort = abort[prm_channel] && active;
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

bind lip_seq lip_seq_chk #(
    .BUILD(BUILD)
) u_seq_chk (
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
    .accept_behind(job.stage.p0 - release_pt[job.stage.channel] >= 32'h8000_0000),
    .rec_valid(job.rec_valid),
    .rec_count(job.rec_count),
    .alloc_slot(alloc_slot),
    .stage_tag(job.stage.tag),
    .stage_channel(job.stage.channel),
    .abort(job.abort),
    .step(job.step),
    .axi_err(evt.axi_err),
    .ctl_pass(ctl.pass),
    .ctl_slot(ctl.slot),
    .prm_tag(ctl.prm.tag),
    .prm_channel(ctl.prm.channel),
    .prm_p0(ctl.prm.p0),
    .prm_log2_np(ctl.prm.log2_np),
    .active_slot(job.active_slot),
    .rec_write(rec_write),
    .done_valid(ingest.done_valid),
    .done_count(ingest.done_count),
    .update(job.update),
    .update_slot(job.update_slot),
    .submit(job.submit),
    .release_wr(job.release_wr),
    .pend_valid(ingest.pend_valid)
);
`endif
