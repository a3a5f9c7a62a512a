`ifndef SYNTHESIS
// Sequencer invariants, bound into lip_seq
module lip_seq_chk
  import lip_pkg::*;
  import lip_seq_program_chk::*;
#(
    parameter int BUILD = BUILD_RD,
    parameter int SUBMIT_ROWS = PRM_ROWS,
    parameter int UPDATE_FIRST = PRM_UPDATE_FIRST,
    parameter int UPDATE_ROWS = PRM_UPDATE_ROWS,
    parameter int LOAD_ROWS = PRM_ROWS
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
    input rec_count_t rec_count,
    input job_record_t rec,
    input logic rec_pop,

    // Job bookkeeping
    input slot_t alloc_slot,
    input job_stage_t stage,
    input logic [1:0] abort,
    input logic step,
    input logic axi_err,
    input pass_t ctl_pass,
    input slot_t ctl_slot,
    input job_prm_t prm,
    input slot_t active_slot,
    input job_record_t [QUEUE_DEPTH:0] rec_write,
    input logic [1:0] done_valid,
    input logic [1:0][31:0] done_count,

    // Request results
    input logic submit_done,
    input logic submit_ok,
    input reason_t submit_reason,
    input logic update_write,

    // Slot RAM engine
    input logic load_req,
    input slot_t load_slot,
    input logic load_grant,
    input logic load_cancel,
    input logic copy_grant,
    input logic copy_update,
    input slot_t copy_slot,
    input logic copy_last,
    input logic copy_busy,
    input logic ram_we,
    input logic [7:0] ram_waddr,
    input prm_row_t ram_write_data,
    input logic bank_we,
    input prm_row_idx_t bank_row,

    // Firmware requests and the events they can meet
    input logic update,
    input slot_t update_slot,
    input logic submit,
    input logic [1:0] release_wr,
    input logic [QUEUE_DEPTH-1:0] pend_valid
);

  localparam pass_t LAST_PASS = program_last(BUILD);
  localparam int GAP_BOUND = 4;

  // Slot timing of the interface specification, in cycles
  localparam int SUBMIT_COPY_LAST = SUBMIT_ROWS + 1;
  localparam int UPDATE_COPY_LAST = UPDATE_ROWS + 1;
  localparam int LOAD_TO_START = LOAD_ROWS + 3;
  localparam int LOAD_SPACING = LOAD_ROWS + 1;
  localparam int LOAD_WAIT_MAX = 47;
  localparam int COPY_BUSY_MAX = 73;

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
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= rec_count_t'(DONE_DEPTH));

  record_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == (rec_count != '0));

  // Completion records as firmware reads them. Every record written is
  // shown once, oldest first, and none is dropped or overwritten.
  job_record_t shown[DONE_DEPTH];
  logic [5:0] shown_count;
  logic [5:0] shown_total;
  logic shown_popped;

  assign shown_popped = rec_pop && shown_count != '0;
  assign shown_total = shown_count - 6'(shown_popped) + 6'(rec_write_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_count <= '0;
    end else begin
      for (int i = 0; i < DONE_DEPTH; i++) begin
        if (i + int'(shown_popped) < DONE_DEPTH) shown[i] <= shown[i+int'(shown_popped)];
      end
      for (int k = 0; k <= QUEUE_DEPTH; k++) begin
        if (k < int'(rec_write_count) && int'(shown_count) - int'(shown_popped) + k < DONE_DEPTH)
          shown[int'(shown_count)-int'(shown_popped)+k] <= rec_write[k];
      end
      shown_count <= shown_total;
    end
  end

  record_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) shown_total <= 6'(DONE_DEPTH))
  else $error("%m: %0d records would be waiting, the store holds %0d", shown_total, DONE_DEPTH);

  record_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 6'(rec_count) == shown_count)
  else $error("%m: DONE_COUNT %0d, %0d records written and not popped", rec_count, shown_count);

  record_shown_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec == shown[0])
  else $error("%m: record of tag 0x%0h shown, the oldest is tag 0x%0h", rec.tag, shown[0].tag);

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
  logic records_ordered;
  logic end_taken;
  logic start_ok;
  logic order_ok;
  logic [4:0] live_count;

  // Checks of one record against the job the model holds in its slot. The
  // record's counts and the model's bookkeeping fields are not compared.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic record_fits(job_record_t written, job_model_t owner,
                                       logic [1:0] abort_now);
    logic fits;
    fits = owner.live && written.tag == owner.tag && written.channel == owner.channel;
    if (!written.status.aborted && !written.status.read_err && !written.status.write_err &&
        owner.last_pass != LAST_PASS)
      fits = 1'b0;
    if (written.status.aborted && !owner.abort_seen && !abort_now[owner.channel]) fits = 1'b0;
    if (owner.abort_early && !written.status.aborted) fits = 1'b0;
    if ((written.status.read_err || written.status.write_err) && !owner.err_seen) fits = 1'b0;
    if (!owner.activated && !written.status.aborted) fits = 1'b0;
    return fits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    logic [QUEUE_DEPTH:0] taken;
    logic [31:0] last_order;
    logic removed_any;

    for (int i = 0; i < QUEUE_DEPTH; i++) model_d[i] = model[i];
    accept_free = 1'b1;
    records_ok = 1'b1;
    records_ordered = 1'b1;
    start_ok = 1'b1;
    order_ok = 1'b1;
    taken = '0;
    end_taken = 1'b0;
    last_order = '0;
    removed_any = 1'b0;

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (model_d[i].live && active && active_slot == slot_t'(i)) begin
        model_d[i].activated = 1'b1;
        if (axi_err_q) model_d[i].err_seen = 1'b1;
        if (stop) model_d[i].stopped = 1'b1;
      end
    end

    // The active job ends first, so that its slot is free for a SUBMIT in
    // the same cycle. At most one record belongs to it, and it comes first.
    for (int k = 0; k <= QUEUE_DEPTH; k++) begin
      if (k < int'(rec_write_count) && !end_taken && active && rec_write[k].slot == active_slot &&
          model_d[active_slot].live && model_d[active_slot].activated) begin
        if (!record_fits(rec_write[k], model_d[active_slot], abort)) records_ok = 1'b0;
        if (k != 0) records_ordered = 1'b0;
        model_d[active_slot].live = 1'b0;
        taken[k] = 1'b1;
        end_taken = 1'b1;
      end
    end

    // SUBMIT acts before ABORT within a cycle
    if (accept) begin
      accept_free = !model_d[alloc_slot].live;
      model_d[alloc_slot] = '0;
      model_d[alloc_slot].live = 1'b1;
      model_d[alloc_slot].tag = stage.tag;
      model_d[alloc_slot].channel = stage.channel;
      model_d[alloc_slot].order = order_next;
    end

    // Pass starts in program order and in submission order
    if (start) begin
      start_ok = model_d[ctl_slot].live && prm.tag == model_d[ctl_slot].tag &&
          ctl_pass == program_next(model_d[ctl_slot].last_pass, BUILD) &&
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

    // Jobs removed by ABORT, the one just accepted included, in submission
    // order. One record per job that leaves, with a status its history
    // allows.
    for (int k = 0; k <= QUEUE_DEPTH; k++) begin
      if (k < int'(rec_write_count) && !taken[k]) begin
        if (!record_fits(rec_write[k], model_d[rec_write[k].slot], abort)) records_ok = 1'b0;
        if (removed_any && model_d[rec_write[k].slot].order <= last_order)
          records_ordered = 1'b0;
        last_order = model_d[rec_write[k].slot].order;
        removed_any = 1'b1;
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

  slot_free_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> accept_free)
  else $error("%m: slot %0d reused before its job's record", alloc_slot);

  queue_count_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(queue_count) == live_count)
  else $error("%m: %0d jobs queued, %0d expected", queue_count, live_count);

  record_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) records_ok)
  else $error("%m: record without its job, twice, or with a status its job cannot have");

  records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) records_ordered)
  else $error("%m: records of one cycle not in the order active, removed, submitted");

  pass_in_program_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_ok)
  else $error("%m: pass %0d of slot %0d out of program order", ctl_pass, ctl_slot);

  job_in_submission_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> order_ok)
  else $error("%m: slot %0d started ahead of an older job", ctl_slot);

  // Record space. The request cycle sees QUEUE_COUNT and DONE_COUNT as they
  // stand, with a job that ends in that cycle still counted once.
  logic room_short;
  logic slot_free;
  logic room_short_q;
  logic slot_free_q;
  logic submit_q;

  assign room_short = 6'(queue_count) + 6'(rec_count) >= 6'(DONE_DEPTH);
  assign slot_free = queue_count < 4'(QUEUE_DEPTH) || end_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_q <= 1'b0;
      room_short_q <= 1'b0;
      slot_free_q <= 1'b0;
    end else begin
      submit_q <= submit;
      room_short_q <= room_short;
      slot_free_q <= slot_free;
    end
  end

  accept_with_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !room_short)
  else $error("%m: SUBMIT accepted with %0d jobs and %0d records", queue_count, rec_count);

  accept_with_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> slot_free);

  record_full_when_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      submit_q && room_short_q && slot_free_q |->
      submit_done && !submit_ok && submit_reason != RSN_QUEUE_FULL)
  else $error("%m: SUBMIT with no record room ended with reason %0d", submit_reason);

  record_full_only_when_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      submit_q && submit_reason == RSN_RECORD_FULL |-> room_short_q && slot_free_q);

  queue_full_when_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      submit_q && !slot_free_q |-> !submit_ok && (submit_reason != RSN_RECORD_FULL));

  // Slot copies and pass-start loads. The checker keeps its own copy of
  // every row written to the slot RAM, and each load must hand the pass
  // exactly the rows its slot held at the load grant.
  prm_row_t rows[QUEUE_DEPTH][PRM_ROWS];
  prm_row_t load_rows[PRM_ROWS];
  job_stage_t staged[QUEUE_DEPTH];
  job_stage_t load_staged;
  logic [QUEUE_DEPTH-1:0] submit_owed;
  logic [QUEUE_DEPTH-1:0] update_owed;
  logic submit_waiting;
  logic update_waiting;
  logic copy_running;
  logic copy_running_update;
  slot_t copy_running_slot;
  int unsigned copy_age;
  logic load_live;
  slot_t load_live_slot;
  int unsigned load_age;
  int unsigned engine_age;
  int unsigned engine_spacing;
  int unsigned bank_rows;
  int unsigned load_waited;
  int unsigned request_age;
  logic prm_locked;
  logic rows_match;
  slot_t ram_write_slot;
  prm_row_idx_t ram_write_row;

  assign {ram_write_slot, ram_write_row} = ram_waddr;
  slot_t copy_slot_next;
  slot_t submit_waiting_slot;
  slot_t update_waiting_slot;

  // The slot a copy grant serves, SUBMIT first
  always_ff @(posedge clk) begin
    if (accept) submit_waiting_slot <= alloc_slot;
    if (update_write) update_waiting_slot <= update_slot;
  end

  assign copy_slot_next = submit_waiting ? submit_waiting_slot : update_waiting_slot;

  always_comb begin
    rows_match = 1'b1;
    for (int r = 0; r < LOAD_ROWS; r++) begin
      if (prm_row(prm, prm_row_idx_t'(r)) != load_rows[r]) rows_match = 1'b0;
    end
  end

  // RAM rows and the staging fields of each slot
  always_ff @(posedge clk) begin
    if (ram_we && int'(ram_write_row) < PRM_ROWS) rows[ram_write_slot][ram_write_row] <= ram_write_data;
    if (accept) staged[alloc_slot] <= stage;
    if (update_write) staged[update_slot].az_start <= stage.az_start;
    if (load_grant) begin
      for (int r = 0; r < PRM_ROWS; r++) load_rows[r] <= rows[load_slot][r];
      load_staged <= staged[load_slot];
    end
  end

  // Copies owed to accepted requests, and the engine's grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_owed <= '0;
      update_owed <= '0;
      submit_waiting <= 1'b0;
      update_waiting <= 1'b0;
      copy_running <= 1'b0;
      copy_running_update <= 1'b0;
      copy_running_slot <= '0;
      copy_age <= 0;
      load_live <= 1'b0;
      load_live_slot <= '0;
      load_age <= 0;
      engine_age <= 0;
      engine_spacing <= 0;
      bank_rows <= 0;
      load_waited <= 0;
      request_age <= 0;
      prm_locked <= 1'b0;
    end else begin
      if (copy_last && copy_running && !copy_running_update) submit_owed[copy_running_slot] <= 1'b0;
      if (copy_last && copy_running && copy_running_update) update_owed[copy_running_slot] <= 1'b0;
      if (accept) submit_owed[alloc_slot] <= 1'b1;
      if (update_write) update_owed[update_slot] <= 1'b1;

      if (copy_grant) begin
        if (submit_waiting) submit_waiting <= 1'b0;
        else update_waiting <= 1'b0;
      end
      if (accept) submit_waiting <= 1'b1;
      if (update_write) update_waiting <= 1'b1;

      copy_age <= copy_age + 1;
      if (copy_last) copy_running <= 1'b0;
      if (copy_grant) begin
        copy_running <= 1'b1;
        copy_running_update <= !submit_waiting;
        copy_running_slot <= copy_slot_next;
        copy_age <= 1;
      end

      load_age <= load_age + 1;
      if (start || load_cancel) load_live <= 1'b0;
      if (load_grant) begin
        load_live <= 1'b1;
        load_live_slot <= load_slot;
        load_age <= 1;
        bank_rows <= 0;
      end
      if (bank_we) bank_rows <= bank_rows + 1;

      engine_age <= engine_age + 1;
      if (copy_grant || load_grant) begin
        engine_age <= 1;
        engine_spacing <= load_grant ? LOAD_SPACING :
            submit_waiting ? SUBMIT_COPY_LAST + 1 : UPDATE_COPY_LAST + 1;
      end
      if (load_cancel) engine_spacing <= 0;

      if (load_req && !load_grant) load_waited <= load_waited + 1;
      else load_waited <= 0;

      request_age <= request_age + 1;
      if (accept || update_write) request_age <= 1;

      if (start) prm_locked <= 1'b1;
      else if (load_grant) prm_locked <= 1'b0;
    end
  end

  // First load after the SUBMIT copy, and no load across an UPDATE copy
  // that was asked for before the grant
  load_after_submit_copy :
  assert property (@(posedge clk) disable iff (!rst_n) load_grant |-> !submit_owed[load_slot])
  else $error("%m: slot %0d loaded before its SUBMIT copy was written", load_slot);

  load_after_update_copy :
  assert property (@(posedge clk) disable iff (!rst_n) load_grant |-> !update_owed[load_slot])
  else $error("%m: slot %0d loaded without the UPDATE asked for before the grant", load_slot);

  // One set in the active bank, the one the cut-off gives
  bank_holds_one_set :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> rows_match)
  else $error("%m: pass of slot %0d started on a bank that is not the slot's set at the grant", ctl_slot);

  bank_holds_staged_job :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> stage_view(prm) == load_staged)
  else $error("%m: pass of slot %0d started on fields that its SUBMIT and UPDATE did not stage", ctl_slot);

  bank_still_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) prm_locked && !load_grant |=> $stable(prm));

  no_copy_during_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> !(load_live && load_age <= LOAD_ROWS))
  else $error("%m: copy wrote slot %0d while a load of slot %0d read its rows", ram_write_slot,
              load_live_slot);

  // Engine timing
  copy_granted_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (submit_waiting || update_waiting) && engine_age >= engine_spacing |-> copy_grant);

  copy_slot_as_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_grant |=> copy_slot == copy_running_slot && copy_update == copy_running_update);

  copy_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_running |-> copy_last == (copy_age == (copy_running_update ? UPDATE_COPY_LAST :
                                                  SUBMIT_COPY_LAST)));

  copy_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> copy_running && ram_write_slot == copy_running_slot && copy_age >= 2 &&
      int'(ram_write_row) == int'(copy_age) - 2 + (copy_running_update ? UPDATE_FIRST : 0));

  grant_after_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_grant || load_grant |-> engine_age >= engine_spacing);

  load_granted_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req && !load_cancel && !submit_waiting && !update_waiting &&
      engine_age >= engine_spacing |-> load_grant);

  load_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) load_waited <= LOAD_WAIT_MAX)
  else $error("%m: load asked for %0d cycles without a grant", load_waited);

  start_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> load_live && load_age == LOAD_TO_START && ctl_slot == load_live_slot &&
      bank_rows == LOAD_ROWS)
  else $error("%m: pass start %0d cycles after its load grant", load_age);

  load_ends_in_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_live && load_age == LOAD_TO_START |-> start);

  bank_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_we |-> load_live && int'(bank_row) == bank_rows);

  first_load_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_grant && !model[load_slot].activated |-> !abort[model[load_slot].channel]);

  // APB wait. The access after an accepted SUBMIT or UPDATE is held while
  // copy_busy is high, from the cycle after the request to the last row of
  // its copies.
  copy_busy_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_busy == (submit_waiting || update_waiting || copy_running));

  copy_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> request_age <= COPY_BUSY_MAX)
  else $error("%m: access held %0d cycles after its request", request_age);

  // Pass progress, with the oldest job found in the checker's own model
  logic [3:0] gap;
  logic head_owed;

  always_comb begin
    logic found;
    slot_t oldest_slot;
    found = 1'b0;
    oldest_slot = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (model[i].live && (!found || model[i].order < model[oldest_slot].order)) begin
        found = 1'b1;
        oldest_slot = slot_t'(i);
      end
    end
    head_owed = !active && found && submit_owed[oldest_slot];
  end

  lip_seq_gap_chk #(
      .BUILD(BUILD)
  ) u_gap (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .stop(stop),
      .load_req(load_req),
      .load_live(load_live),
      .ctl_pass(ctl_pass),
      .prm_p0(prm.p0),
      .prm_log2_np(prm.log2_np),
      .prm_channel(prm.channel),
      .done_valid(done_valid),
      .done_count(done_count),
      .step(step),
      .held(held),
      .abort(abort),
      .queue_empty(queue_count == 4'd0),
      .busy(busy),
      .head_owed(head_owed),
      .gap(gap)
  );

  next_pass_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gap <= 4'(GAP_BOUND))
  else $error("%m: no load asked for %0d cycles after the last pass ended", gap);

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
  logic load_update;
  logic load_update_before;
  logic load_req_before;
  logic load_grant_before;
  slot_t update_slot_before;
  logic load_abort;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned update_before_start_hits;
  int unsigned update_at_start_hits;
  int unsigned update_after_start_hits;
  int unsigned submit_at_end_hits;
  int unsigned submit_full_at_end_hits;
  int unsigned submit_last_free_at_end_hits;
  int unsigned abort_at_end_hits;
  int unsigned release_at_raw_end_hits;
  int unsigned update_before_load_hits;
  int unsigned update_at_grant_hits;
  int unsigned update_after_grant_hits;
  int unsigned abort_in_first_load_hits;
  int unsigned submit_record_full_hits;
  longint unsigned grant_stamp;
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
  assign own_abort = abort[prm.channel] && active;
  assign raw_end = active && pend_before[active_slot] && !pend_valid[active_slot];
  assign release_any = release_wr != 2'b00;
  assign load_update = update && update_write;
  assign load_abort = abort[model[load_live_slot].channel] && load_live && !model[load_live_slot].started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_before <= '0;
      release_before <= 1'b0;
      update_before <= 1'b0;
      start_before <= 1'b0;
      abort_before <= 1'b0;
      load_update_before <= 1'b0;
      load_req_before <= 1'b0;
      load_grant_before <= 1'b0;
      update_slot_before <= '0;
    end else begin
      load_update_before <= load_update;
      load_req_before <= load_req;
      load_grant_before <= load_grant;
      update_slot_before <= update_slot;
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
      update_before_load_hits <= 0;
      update_at_grant_hits <= 0;
      update_after_grant_hits <= 0;
      abort_in_first_load_hits <= 0;
      submit_record_full_hits <= 0;
    end else begin
      if (load_update_before && load_req && !load_req_before && update_slot_before == load_slot)
        update_before_load_hits <= update_before_load_hits + 1;
      if (load_update && load_grant && update_slot == load_slot)
        update_at_grant_hits <= update_at_grant_hits + 1;
      if (load_update && load_grant_before && update_slot == load_live_slot)
        update_after_grant_hits <= update_after_grant_hits + 1;
      if (load_abort) abort_in_first_load_hits <= abort_in_first_load_hits + 1;
      if (submit && room_short && slot_free) submit_record_full_hits <= submit_record_full_hits + 1;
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
      grant_stamp <= 0;
    end else begin
      if (load_grant) grant_stamp <= stamp;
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
    .BUILD(BUILD),
    .SUBMIT_ROWS(SUBMIT_ROWS),
    .UPDATE_FIRST(UPDATE_FIRST),
    .UPDATE_ROWS(UPDATE_ROWS),
    .LOAD_ROWS(LOAD_ROWS)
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
    .rec(job.rec),
    .rec_pop(job.rec_pop),
    .alloc_slot(alloc_slot),
    .stage(job.stage),
    .abort(job.abort),
    .step(job.step),
    .axi_err(evt.axi_err),
    .ctl_pass(ctl.pass),
    .ctl_slot(ctl.slot),
    .prm(ctl.prm),
    .active_slot(job.active_slot),
    .rec_write(rec_write),
    .done_valid(ingest.done_valid),
    .done_count(ingest.done_count),
    .submit_done(job.submit_done),
    .submit_ok(job.submit_ok),
    .submit_reason(job.submit_reason),
    .update_write(update_write),
    .load_req(load_req),
    .load_slot(load_slot),
    .load_grant(load_grant),
    .load_cancel(load_cancel),
    .copy_grant(copy_grant),
    .copy_update(copy_update),
    .copy_slot(copy_slot),
    .copy_last(copy_last),
    .copy_busy(job.copy_busy),
    .ram_we(ram_we),
    .ram_waddr(ram_waddr),
    .ram_write_data(job.copy_data),
    .bank_we(bank_we),
    .bank_row(bank_row),
    .update(job.update),
    .update_slot(job.update_slot),
    .submit(job.submit),
    .release_wr(job.release_wr),
    .pend_valid(ingest.pend_valid)
);
`endif
