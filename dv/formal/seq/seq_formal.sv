// Formal harness for lip_seq: job queue, pass order, abort and pass progress
module seq_formal
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD,
    // Cycles from the end of a pass to the next start
    parameter int GAP_BOUND = 4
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
  localparam pass_t FIRST_PASS = (BUILD == BUILD_CS) ? PASS_T : PASS_R;
  localparam pass_t LAST_PASS = (BUILD == BUILD_CS) ? PASS_S3 : PASS_D;
  localparam pass_t RAW_PASS = (BUILD == BUILD_CS) ? PASS_S1 : PASS_A;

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
      .BUILD (BUILD),
      .LOG2_N(LOG2_N_MIN)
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
  // the modular compares still order them.
  job_prm_t stage;
  job_prm_t stage_d;
  logic stage_written;

  always_comb begin
    stage_d = '0;
    stage_d.tag = 16'(any_stage_tag);
    stage_d.channel = any_stage_channel;
    stage_d.mode = job_mode_t'(any_stage_mode);
    stage_d.hold_raw = any_stage_hold;
    stage_d.out_fmt = FMT_SLC;
    stage_d.log2_nr = log2n_t'(LOG2_N_MIN);
    stage_d.log2_np = log2n_t'(LOG2_N_MIN);
    stage_d.chirp_len = 15'd4;
    stage_d.aperture = 15'd8;
    stage_d.az_start = index_t'(any_stage_az_start);
    stage_d.p0 = 32'(any_stage_p0);
    stage_d.out_stride = 32'd2048;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || any_stage_write) stage <= stage_d;
    stage_written <= !rst_n || any_stage_write;
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      ingest.cfg[ch] = '0;
      ingest.cfg[ch].enable = 1'b1;
      ingest.cfg[ch].log2_nr = log2n_t'(LOG2_N_MIN);
    end
  end

  // Firmware requests. Records are read as soon as they are shown.
  assign job.stage = stage;
  assign job.submit = any_submit;
  assign job.update = any_update;
  assign job.update_slot = any_update_slot;
  assign job.abort = any_abort;
  assign job.resume = any_resume;
  assign job.step = any_step;
  assign job.release_wr = any_release_wr;
  assign job.release_val = {32'(any_release_val[1]), 32'(any_release_val[0])};
  assign job.rec_pop = job.rec_valid;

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
    submit_tag_q <= stage.tag;
  end

  // Job accounting at the ports. A job that leaves the queue adds one
  // record, and records beyond eight overwrite the oldest, which happens
  // even with prompt reads when nine jobs end in one cycle (SUBMIT into the
  // slot of the job that ends, and ABORT of both channels, with the queue
  // full).
  logic accepted;
  logic [3:0] queue_count_q;
  logic [3:0] rec_count_q;
  logic rec_pop_q;
  logic [4:0] ended;
  logic [4:0] rec_expected;
  logic dropped;
  logic checked;

  assign accepted = job.submit_done && submit_q && job.submit_ok;
  assign ended = 5'(queue_count_q) + 5'(accepted) - 5'(job.queue_count);
  assign rec_expected = 5'(rec_count_q) - 5'(rec_pop_q) + ended;
  assign dropped = checked && rec_expected > 5'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      rec_count_q <= '0;
      rec_pop_q <= 1'b0;
      checked <= 1'b0;
    end else begin
      queue_count_q <= job.queue_count;
      rec_count_q <= job.rec_count;
      rec_pop_q <= job.rec_valid;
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
    logic may_drop;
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

  always_ff @(posedge clk) stage_channel_q <= stage.channel;

  // State of each watched job including this cycle's events, before its
  // record is popped
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      logic active;

      submitted[w] = job.submit && stage.tag == watch_tag[w];
      popped[w] = job.rec_valid && job.rec.tag == watch_tag[w];
      started[w] = pass.ctl.start && pass.ctl.prm.tag == watch_tag[w];

      now[w] = watch[w];
      if (submitted[w]) now[w].tried = 1'b1;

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
        if (dropped) now[w].may_drop = 1'b1;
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

  // Pass progress. The gap counts cycles in which a job waits, every unit is
  // idle, and nothing holds the sequencer: no step request, no hold, no
  // ABORT, and for the raw pass no segment still being written by ingest.
  logic [3:0] gap;
  logic [31:0] seg_last;
  logic raw_wait;
  logic raw_wait_q;
  logic step_q;
  logic blocked;

  assign seg_last = pass.ctl.prm.p0 + (32'd1 << pass.ctl.prm.log2_np) - 32'd1;
  assign raw_wait = pass.ctl.pass == program_next(PASS_NONE) &&
      !(ingest.done_valid[pass.ctl.prm.channel] &&
        (ingest.done_count[pass.ctl.prm.channel] - seg_last < 32'h8000_0000));
  assign blocked = raw_wait || raw_wait_q || job.step || step_q || job.held ||
      job.abort != '0 || abort_q != '0 || job.queue_count == 4'd0 || pass.busy != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap <= '0;
      raw_wait_q <= 1'b0;
      step_q <= 1'b0;
    end else begin
      raw_wait_q <= raw_wait;
      step_q <= job.step;
      if (pass.ctl.start || pass.ctl.stop || blocked) gap <= '0;
      else if (gap != 4'hf) gap <= gap + 4'd1;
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

      // The staging bank is settled before SUBMIT
      if (job.submit) assume (!stage_written);

      // A unit raises busy only in the cycle after start
      for (int u = 0; u < UNIT_COUNT; u++) begin
        if (pass.busy[u] && !busy_q[u]) assume (start_q);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && age == 2'd3) begin
      // Nothing lost or duplicated, and the record FIFO never overflows
      assert (job.queue_count <= 4'(QUEUE_DEPTH));
      assert (job.rec_count <= 4'(QUEUE_DEPTH));
      if (checked) begin
        assert (job.queue_count <= queue_count_q + 4'(accepted));
        assert (5'(job.rec_count) == (dropped ? 5'(QUEUE_DEPTH) : rec_expected));
      end

      for (int w = 0; w < 2; w++) begin
        // One record per watched job, for its own slot and channel
        if (popped[w]) begin
          assert (now[w].live);
          assert (job.rec.slot == now[w].slot);
          assert (job.rec.channel == now[w].channel);
        end
        if (now[w].live && !now[w].may_drop)
          assert (job.queue_count != 4'd0 || job.rec_count != 4'd0);

        // Passes start in program order, in the job's slot, never after a
        // stop or an ABORT of the job's channel
        if (started[w]) begin
          assert (now[w].live);
          assert (pass.ctl.slot == now[w].slot);
          assert (pass.ctl.pass == program_next(watch[w].last_pass));
          assert (!watch[w].abort_seen && !watch[w].stopped);
        end

        // A clean record only after the whole program, ABORTED only after an
        // ABORT of the job's own channel, and an error only while active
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

      // The next pass follows within the bound
      assert (gap <= 4'(GAP_BOUND));
    end
  end

endmodule
