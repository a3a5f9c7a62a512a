// Formal harness for lip_seq: job queue, records, pass order, slot copies and loads
module seq_formal
  import lip_pkg::*;
  import lip_seq_program_chk::*;
#(
    parameter int BUILD = BUILD_RD,
    // Cycles from the end of a pass to the next load request
    parameter int GAP_BOUND = 4,
    // Property group: 0 queue and pass order, 1 records, 2 copy and load interlock
    parameter int CHECKS = `SEQ_CHECKS,
    // Slot rows at a small size: the steering row and AZ_START
    parameter int SUBMIT_ROWS = 2,
    parameter int UPDATE_FIRST = 1,
    parameter int UPDATE_ROWS = 1,
    parameter int LOAD_ROWS = 2
) (
    input logic clk,

    // Firmware, free in every cycle
    input logic any_stage_write,
    input logic [1:0] any_stage_tag,
    input logic any_stage_channel,
    input logic any_stage_mode,
    input logic any_stage_hold,
    input logic [3:0] any_stage_p0,
    input logic [8:0] any_stage_az_start,
    input logic any_submit,
    input logic any_update,
    input slot_t any_update_slot,
    input logic [1:0] any_abort,
    input logic any_pop,
    input logic any_resume,
    input logic any_step,
    input logic [1:0] any_release_wr,
    input logic [1:0][8:0] any_release_val,

    // Units, ingest and memory port events
    input logic [UNIT_COUNT-1:0] any_busy,
    input logic [1:0] any_done_valid,
    input logic [1:0][8:0] any_done_count,
    input logic any_slot_bad,
    input logic any_shift_sat,
    input logic [1:0] any_nonfinite,
    input logic any_out_sat,
    input logic any_axi_err,
    input logic any_axi_err_write,
    input resp_t any_axi_err_resp,
    input logic [1:0] any_axi_err_addr
);

  localparam job_mode_t BUILD_MODE = (BUILD == BUILD_CS) ? MODE_CS : MODE_RD;
  localparam pass_t LAST_PASS = program_last(BUILD);
  localparam pass_t RAW_PASS = (BUILD == BUILD_CS) ? PASS_S1 : PASS_A;

  // Reset in the first cycle only
  logic [1:0] age = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
  end

  assign rst_n = age != 2'd0;

  lip_job_if job ();
  lip_pass_if pass ();
  lip_evt_if evt ();
  lip_ingest_if ingest ();

  lip_seq #(
      .BUILD(BUILD),
      .LOG2_N(LOG2_N_MIN),
      .SUBMIT_ROWS(SUBMIT_ROWS),
      .UPDATE_FIRST(UPDATE_FIRST),
      .UPDATE_ROWS(UPDATE_ROWS),
      .LOAD_ROWS(LOAD_ROWS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job),
      .pass  (pass),
      .evt   (evt),
      .ingest(ingest)
  );

  // Tags of the two watched jobs. The design never reads a tag, so two bits
  // are enough to tell the watched jobs from every other one.
  localparam logic [15:0] TAG_FIRST = 16'd1;
  localparam logic [15:0] TAG_SECOND = 16'd2;

  // Staging bank, written by register writes between submissions. Only the
  // fields that steer the queue are free. The rest hold one valid job of
  // 256 by 256 samples, because the checks on them only accept or reject.
  // P0 stays below 16 and the release and ingest counts below 512, where
  // the modular compares still order them. lip_seq sees the checked fields
  // directly and the whole set as the rows of the slot copy.
  job_prm_t bank;
  job_prm_t bank_d;
  logic stage_written;
  logic stage_write;

  always_comb begin
    bank_d = '0;
    bank_d.tag = 16'(any_stage_tag);
    bank_d.channel = any_stage_channel;
    bank_d.mode = job_mode_t'(any_stage_mode);
    bank_d.hold_raw = any_stage_hold;
    bank_d.out_fmt = FMT_SLC;
    bank_d.log2_nr = log2n_t'(LOG2_N_MIN);
    bank_d.log2_np = log2n_t'(LOG2_N_MIN);
    bank_d.chirp_len = 15'd4;
    bank_d.aperture = 15'd8;
    bank_d.az_start = index_t'(any_stage_az_start);
    bank_d.p0 = 32'(any_stage_p0);
    bank_d.out_stride = 32'd2048;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stage_write) bank <= bank_d;
    stage_written <= !rst_n || stage_write;
  end

  always_ff @(posedge clk) job.copy_data <= prm_row(bank, job.copy_row);

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      ingest.cfg[ch] = '0;
      ingest.cfg[ch].enable = 1'b1;
      ingest.cfg[ch].log2_nr = log2n_t'(LOG2_N_MIN);
    end
  end

  // Firmware requests. Every request is an APB access, and the access after
  // an accepted SUBMIT or UPDATE waits while copy_busy is high, so no request
  // follows a request or a busy cycle.
  logic request;
  logic request_q;
  logic copy_busy_q;

  assign stage_write = any_stage_write;
  assign request = any_stage_write || any_submit || any_update || any_abort != '0 || any_pop ||
      any_resume || any_step || any_release_wr != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      copy_busy_q <= 1'b0;
    end else begin
      request_q <= request;
      copy_busy_q <= job.copy_busy;
    end
  end

  assign job.stage = stage_view(bank);
  assign job.submit = any_submit;
  assign job.update = any_update;
  assign job.update_slot = any_update_slot;
  assign job.abort = any_abort;
  assign job.resume = any_resume;
  assign job.step = any_step;
  assign job.release_wr = any_release_wr;
  assign job.release_val = {32'(any_release_val[1]), 32'(any_release_val[0])};
  assign job.rec_pop = any_pop;

  assign pass.busy = any_busy;
  assign ingest.done_valid = any_done_valid;
  assign ingest.done_count = {32'(any_done_count[1]), 32'(any_done_count[0])};

  assign evt.slot_bad = any_slot_bad;
  assign evt.shift_sat = any_shift_sat;
  assign evt.nonfinite = any_nonfinite;
  assign evt.out_sat = any_out_sat;
  assign evt.axi_err = any_axi_err;
  assign evt.axi_err_write = any_axi_err_write;
  assign evt.axi_err_resp = any_axi_err_resp;
  assign evt.axi_err_addr = addr_t'(any_axi_err_addr);

  // Previous cycle
  logic submit_q;
  logic [15:0] submit_tag_q;
  logic [1:0] abort_q;
  logic axi_err_q;
  logic start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_q <= 1'b0;
      abort_q <= '0;
      axi_err_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      submit_q <= job.submit;
      abort_q <= job.abort;
      axi_err_q <= evt.axi_err;
      start_q <= pass.ctl.start;
    end
    submit_tag_q <= bank.tag;
  end

  // Job accounting at the ports. A job that leaves the queue adds one
  // record, and no record is ever dropped. The request cycle counts the jobs
  // and waiting records as they stand, a job that ends then included once.
  logic accepted;
  logic [3:0] queue_count_q;
  rec_count_t rec_count_q;
  logic rec_popped_q;
  logic [5:0] ended;
  logic [5:0] rec_expected;
  logic room_short_q;
  logic checked;

  assign accepted = job.submit_done && submit_q && job.submit_ok;
  assign ended = 6'(queue_count_q) + 6'(accepted) - 6'(job.queue_count);
  assign rec_expected = 6'(rec_count_q) - 6'(rec_popped_q) + ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      rec_count_q <= '0;
      rec_popped_q <= 1'b0;
      room_short_q <= 1'b0;
      checked <= 1'b0;
    end else begin
      queue_count_q <= job.queue_count;
      rec_count_q <= job.rec_count;
      rec_popped_q <= job.rec_pop && job.rec_valid;
      room_short_q <= 6'(job.queue_count) + 6'(job.rec_count) >= 6'(DONE_DEPTH);
      checked <= 1'b1;
    end
  end

  // Watched jobs. The first is the job that carries TAG_FIRST, and the
  // second is submitted after it. The design never reads a tag, so giving
  // each of them a tag no other job carries loses nothing.
  typedef struct packed {
    logic tried;
    logic live;
    logic done;
    slot_t slot;
    logic channel;
    logic activated;
    logic started;
    pass_t last_pass;
    logic abort_seen;
    logic abort_early;
    logic err_seen;
    logic stopped;
    logic replaced;
  } watch_t;

  localparam int FIRST = 0;
  localparam int SECOND = 1;

  watch_t watch[2];
  watch_t now[2];
  logic [1:0][15:0] watch_tag;
  logic [1:0] submitted;
  logic [1:0] popped;
  logic [1:0] started;
  logic stage_channel_q;

  assign watch_tag = {TAG_SECOND, TAG_FIRST};

  always_ff @(posedge clk) stage_channel_q <= bank.channel;

  // State of each watched job including this cycle's events, before its
  // record is popped
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      logic active;

      submitted[w] = job.submit && bank.tag == watch_tag[w];
      popped[w] = job.rec_pop && job.rec_valid && job.rec.tag == watch_tag[w];
      started[w] = pass.ctl.start && watch[w].live && !watch[w].replaced &&
          pass.ctl.slot == watch[w].slot;

      now[w] = watch[w];
      if (submitted[w]) now[w].tried = 1'b1;

      // A later job in the same slot shows that this one has left the queue,
      // though its record may still wait
      if (accepted && submit_tag_q != watch_tag[w] && job.submit_slot == watch[w].slot)
        now[w].replaced = 1'b1;

      // SUBMIT acts before ABORT within a cycle
      if (accepted && submit_tag_q == watch_tag[w]) begin
        now[w].live = 1'b1;
        now[w].slot = job.submit_slot;
        now[w].channel = stage_channel_q;
        now[w].abort_seen = abort_q[stage_channel_q];
        now[w].abort_early = abort_q[stage_channel_q];
      end

      active = now[w].live && job.active && job.active_slot == now[w].slot;
      if (now[w].live) begin
        if (active) now[w].activated = 1'b1;
        if (started[w]) begin
          now[w].started = 1'b1;
          now[w].last_pass = pass.ctl.pass;
        end
        if (active && axi_err_q) now[w].err_seen = 1'b1;
        if (active && pass.ctl.stop) now[w].stopped = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (!rst_n) begin
        watch[w] <= '0;
      end else begin
        watch[w] <= now[w];
        // ABORT in this cycle counts from the next one, so a start that was
        // already decided is still allowed
        if (now[w].live && job.abort[now[w].channel]) begin
          watch[w].abort_seen <= 1'b1;
          if (now[w].last_pass != LAST_PASS && !now[w].err_seen && !now[w].stopped)
            watch[w].abort_early <= 1'b1;
        end
        if (popped[w]) begin
          watch[w].live <= 1'b0;
          watch[w].done <= 1'b1;
        end
      end
    end
  end

  logic [UNIT_COUNT-1:0] busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_q <= '0;
    else busy_q <= pass.busy;
  end

  // Environment
  always_comb begin
    if (rst_n) begin

      // Every watched tag is submitted once, the second after the first
      // was accepted
      if (submitted[FIRST]) assume (!watch[FIRST].tried);
      if (submitted[SECOND]) assume (!watch[SECOND].tried && watch[FIRST].live);

      // The staging bank is settled before SUBMIT, and requests are APB
      // accesses that wait for a copy
      if (job.submit) assume (!stage_written);
      if (request) assume (!request_q && !copy_busy_q);

      // A unit raises busy only in the cycle after start
      for (int u = 0; u < UNIT_COUNT; u++) begin
        if (pass.busy[u] && !busy_q[u]) assume (start_q);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && age == 2'd3) begin
      // Nothing lost or duplicated, the record store never overflows, and
      // SUBMIT keeps room for the record of every job it accepts
      if (CHECKS == 1) begin
        assert (job.queue_count <= 4'(QUEUE_DEPTH));
        assert (job.rec_count <= rec_count_t'(DONE_DEPTH));
        assert (6'(job.queue_count) + 6'(job.rec_count) <= 6'(DONE_DEPTH));
        if (checked) begin
          assert (job.queue_count <= queue_count_q + 4'(accepted));
          assert (6'(job.rec_count) == rec_expected);
          if (submit_q && room_short_q) assert (job.submit_done && !job.submit_ok);
          if (submit_q && job.submit_reason == RSN_RECORD_FULL) assert (room_short_q);
        end
      end

      if (CHECKS == 0) begin
        for (int w = 0; w < 2; w++) begin
          // One record per watched job, for its own slot and channel
          if (popped[w]) begin
            assert (now[w].live);
            assert (job.rec.slot == now[w].slot);
            assert (job.rec.channel == now[w].channel);
          end
          if (now[w].live) assert (job.queue_count != 4'd0 || job.rec_count != '0);

          // Passes start in program order, never after a stop or an ABORT of
          // the job's channel. A start is matched to the job by its slot,
          // because the bank contents are cut here (the interlock proof
          // covers them).
          if (started[w]) begin
            assert (now[w].live);
            assert (pass.ctl.pass == program_next(watch[w].last_pass, BUILD));
            assert (!watch[w].abort_seen && !watch[w].stopped);
          end

          // A clean record only after the whole program, ABORTED only after
          // an ABORT of the job's own channel, and an error only while active
          if (popped[w]) begin
            if (!job.rec.status.aborted && !job.rec.status.read_err && !job.rec.status.write_err)
              assert (now[w].last_pass == LAST_PASS);
            if (job.rec.status.aborted) assert (now[w].abort_seen);
            if (now[w].abort_early) assert (job.rec.status.aborted);
            if (job.rec.status.read_err || job.rec.status.write_err) assert (now[w].err_seen);
            if (!now[w].activated) assert (job.rec.status.aborted);
          end
        end

        // Submission order, whatever the channel
        if (started[SECOND] && !watch[SECOND].started) begin
          assert (watch[FIRST].started || watch[FIRST].abort_seen || watch[FIRST].err_seen ||
                  watch[FIRST].done);
        end
      end
    end
  end

endmodule

// Slot copies, pass-start loads and pass progress, watched inside lip_seq
module seq_watch
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD,
    parameter int GAP_BOUND = 4,
    parameter int CHECKS = 0,
    parameter int SUBMIT_ROWS = PRM_ROWS,
    parameter int UPDATE_ROWS = PRM_UPDATE_ROWS,
    parameter int LOAD_ROWS = PRM_ROWS
) (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input slot_t alloc_slot,
    input logic update_write,
    input slot_t update_slot,
    input logic load_req,
    input slot_t load_slot,
    input logic load_grant,
    input logic load_cancel,
    input logic copy_grant,
    input logic copy_last,
    input logic ram_we,
    input logic [7:0] ram_waddr,
    input logic ram_re,
    input logic [7:0] ram_raddr,
    input logic bank_we,
    input prm_row_idx_t bank_row,
    input logic start,
    input logic stop,
    input slot_t ctl_slot,
    input pass_t ctl_pass,
    input logic [31:0] prm_p0,
    input log2n_t prm_log2_np,
    input logic prm_channel,
    input logic [QUEUE_DEPTH-1:0] slot_valid,
    input logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older,
    input logic active,
    input slot_t active_slot,
    input logic held,
    input logic step,
    input logic [1:0] abort,
    input logic [UNIT_COUNT-1:0] busy,
    input logic [1:0] done_valid,
    input logic [1:0][31:0] done_count
);

  localparam int SUBMIT_COPY_LAST = SUBMIT_ROWS + 1;
  localparam int UPDATE_COPY_LAST = UPDATE_ROWS + 1;
  localparam int LOAD_TO_START = LOAD_ROWS + 3;

  slot_t ram_write_slot;
  slot_t ram_read_slot;
  logic [QUEUE_DEPTH-1:0] submit_owed;
  logic [QUEUE_DEPTH-1:0] update_owed;
  logic submit_waiting;
  slot_t submit_waiting_slot;
  slot_t update_waiting_slot;
  logic copy_running;
  logic copy_running_update;
  slot_t copy_running_slot;
  logic [4:0] copy_age;
  logic load_live;
  slot_t load_live_slot;
  logic [4:0] load_age;
  logic [4:0] bank_rows;

  assign ram_write_slot = ram_waddr[PRM_ROW_BITS+:3];
  assign ram_read_slot = ram_raddr[PRM_ROW_BITS+:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_owed <= '0;
      update_owed <= '0;
      submit_waiting <= 1'b0;
      submit_waiting_slot <= '0;
      update_waiting_slot <= '0;
      copy_running <= 1'b0;
      copy_running_update <= 1'b0;
      copy_running_slot <= '0;
      copy_age <= '0;
      load_live <= 1'b0;
      load_live_slot <= '0;
      load_age <= '0;
      bank_rows <= '0;
    end else begin
      if (copy_last && copy_running && !copy_running_update) submit_owed[copy_running_slot] <= 1'b0;
      if (copy_last && copy_running && copy_running_update) update_owed[copy_running_slot] <= 1'b0;
      if (accept) submit_owed[alloc_slot] <= 1'b1;
      if (update_write) update_owed[update_slot] <= 1'b1;

      if (copy_grant) submit_waiting <= 1'b0;
      if (accept) begin
        submit_waiting <= 1'b1;
        submit_waiting_slot <= alloc_slot;
      end
      if (update_write) update_waiting_slot <= update_slot;

      if (copy_age != 5'h1f) copy_age <= copy_age + 5'd1;
      if (copy_last) copy_running <= 1'b0;
      if (copy_grant) begin
        copy_running <= 1'b1;
        copy_running_update <= !submit_waiting;
        copy_running_slot <= submit_waiting ? submit_waiting_slot : update_waiting_slot;
        copy_age <= 5'd1;
      end

      if (load_age != 5'h1f) load_age <= load_age + 5'd1;
      if (start || load_cancel) load_live <= 1'b0;
      if (load_grant) begin
        load_live <= 1'b1;
        load_live_slot <= load_slot;
        load_age <= 5'd1;
        bank_rows <= '0;
      end
      if (bank_we && bank_rows != 5'h1f) bank_rows <= bank_rows + 5'd1;
    end
  end

  // Pass progress, with the oldest job found from the queue's own order
  logic [3:0] gap;
  logic head_owed;

  always_comb begin
    head_owed = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic oldest;
      oldest = slot_valid[i];
      for (int j = 0; j < QUEUE_DEPTH; j++) if (slot_valid[j] && older[j][i]) oldest = 1'b0;
      if (oldest && submit_owed[i] && !active) head_owed = 1'b1;
    end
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
      .prm_p0(prm_p0),
      .prm_log2_np(prm_log2_np),
      .prm_channel(prm_channel),
      .done_valid(done_valid),
      .done_count(done_count),
      .step(step),
      .held(held),
      .abort(abort),
      .queue_empty(slot_valid == '0),
      .busy(busy),
      .head_owed(head_owed),
      .gap(gap)
  );

  always_comb begin
    if (rst_n) begin
      if (CHECKS == 0) begin
        assert (gap <= 4'(GAP_BOUND));
      end

      // The active job holds its slot until its record is written, and the
      // queued jobs are in one order
      if (CHECKS == 1) begin
        if (active) assert (slot_valid[active_slot]);
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (i != j && slot_valid[i] && slot_valid[j]) assert (older[i][j] != older[j][i]);
          end
        end
      end

      if (CHECKS == 2) begin
        // No load before the job's SUBMIT copy, and none across an UPDATE
        // copy asked for before the grant
        if (load_grant) begin
          assert (!submit_owed[load_slot]);
          assert (!update_owed[load_slot]);
        end

        // One engine: no RAM write while a load reads, no read outside a
        // load, and every read of a load from its own slot
        if (load_live && load_age <= 5'(LOAD_ROWS)) assert (!ram_we);
        if (ram_re) assert (load_live && ram_read_slot == load_live_slot);
        if (ram_we) assert (copy_running);

        // A copy writes its rows and ends at its stated length
        if (copy_running) begin
          assert (copy_last == (copy_age == (copy_running_update ? 5'(UPDATE_COPY_LAST) :
                                              5'(SUBMIT_COPY_LAST))));
          if (ram_we) assert (ram_write_slot == copy_running_slot);
        end

        // The bank takes every row of the load in order, and the pass starts
        // on the full set
        if (bank_we) assert (load_live && 5'(bank_row) == bank_rows);
        if (start) assert (load_live && load_age == 5'(LOAD_TO_START) && bank_rows == 5'(LOAD_ROWS) &&
                           ctl_slot == load_live_slot);
        if (load_live && load_age == 5'(LOAD_TO_START)) assert (start);
      end
    end
  end

endmodule

bind lip_seq seq_watch #(
    .BUILD(BUILD),
    .CHECKS(`SEQ_CHECKS),
    .SUBMIT_ROWS(SUBMIT_ROWS),
    .UPDATE_ROWS(UPDATE_ROWS),
    .LOAD_ROWS(LOAD_ROWS)
) u_watch (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .alloc_slot(alloc_slot),
    .update_write(update_write),
    .update_slot(job.update_slot),
    .load_req(load_req),
    .load_slot(load_slot),
    .load_grant(load_grant),
    .load_cancel(load_cancel),
    .copy_grant(copy_grant),
    .copy_last(copy_last),
    .ram_we(ram_we),
    .ram_waddr(ram_waddr),
    .ram_re(ram_re),
    .ram_raddr(ram_raddr),
    .bank_we(bank_we),
    .bank_row(bank_row),
    .start(ctl.start),
    .stop(ctl.stop),
    .ctl_slot(ctl.slot),
    .ctl_pass(ctl.pass),
    .prm_p0(ctl.prm.p0),
    .prm_log2_np(ctl.prm.log2_np),
    .prm_channel(ctl.prm.channel),
    .slot_valid(slot_valid),
    .older(older),
    .active(job.active),
    .active_slot(job.active_slot),
    .held(job.held),
    .step(job.step),
    .abort(job.abort),
    .busy(pass.busy),
    .done_valid(ingest.done_valid),
    .done_count(ingest.done_count)
);
