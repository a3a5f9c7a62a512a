// Top-level corner cases compared with the model: size change, read error, abort

// Model jobs keep their buffers clear of the plain jobs of the same test
localparam longint ModelOffset = 40'h4_0000_0000;

longint ar_accepted;
longint r_bursts_done;
tb_record_t model_record;

function tb_job model_job(int channel, int log2_nr, int log2_np, logic [31:0] p0);
  tb_job job;
  job = chain_job(channel, log2_nr, p0);
  job.log2_np = log2_np;
  job.work_base = WORK + ModelOffset;
  job.out_base = OUTPUT + ModelOffset;
  return job;
endfunction

// Model setup and a header-only segment, overwritten with the scene once ingest is done
task model_setup(int channel, int log2_nr, int log2_np, logic [31:0] p0);
  longint ring;
  longint status;
  bit ok;
  int pulses;
  ring = channel == 0 ? RING0 : RING1;
  status = channel == 0 ? STATUS0 : STATUS1;
  pulses = 1 << log2_np;
  if (tb_chain_setup(
          1,
          0,
          channel,
          log2_nr,
          log2_np,
          log2_np + 1,
          p0,
          ring,
          status,
          WORK + ModelOffset,
          OUTPUT + ModelOffset,
          TABLES + ModelOffset,
          seed
      ) != 0)
    check(0, "model setup failed");
  channel_setup(channel, log2_nr, log2_np + 1, ring, status);
  move_release(channel, p0);
  channel_enable(channel, 1);
  for (int row = -1; row < pulses; row++) begin
    if (channel == 0) digitizer0.send(make_pulse(0, row < 0 ? p0 - 2 : p0 + row, row < 0 ? 4 : 0));
    else digitizer1.send(make_pulse(1, row < 0 ? p0 - 2 : p0 + row, row < 0 ? 4 : 0));
  end
  wait_ingest(channel, p0 + pulses - 1, longint'(pulses) * ((1 << log2_nr) / 2 + 64) + 100_000,
              ok);
  tb_chain_preload();
endtask

// Model job of a channel at 256 x 256, the smallest size SUBMIT takes. The
// short-pulse scene is used because the default chirp does not fit 256 cells.
task small_model_setup(int channel, logic [31:0] p0, output tb_job job);
  tb_chain_variant(SceneShortPulse);
  model_setup(channel, 8, 8, p0);
  job = model_job(channel, 8, 8, p0);
endtask

// Model passes up to a pass boundary, compared there
task model_compare(ref int next, input int pass, string what);
  longint mismatches;
  while (next < 6 && rd_program[next] <= pass) begin
    mismatches = tb_chain_pass(rd_program[next], rd_program[next] == pass);
    check(mismatches == 0, $sformatf(
          "%s pass %s: %0d words differ from the model",
          what,
          pass_names[rd_program[next]],
          mismatches
          ));
    next++;
  end
endtask

// Runs the queue with STEP set until the model job's record. Holds of other
// jobs are resumed, and their records are checked against expected status.
task model_run(int model_slot, int model_tag, longint timeout, string what,
               int other_tag = -1, logic [31:0] other_status = 0);
  tb_record_t record;
  logic [31:0] status;
  longint start;
  longint pass_start;
  int next;
  int pass;
  bit done;
  bit other_seen;
  start = cycle;
  pass_start = cycle;
  next = 0;
  done = 0;
  other_seen = 0;
  while (!done && cycle - start < timeout) begin
    reg_read("STATUS", status);
    if (get("STATUS.DONE_COUNT", status) != 0) begin
      pop_record(record);
      if (record.tag == model_tag) begin
        done = 1;
        model_record = record;
      end else begin
        check(record.tag == other_tag && !other_seen, $sformatf(
              "%s: record of tag %0d", what, record.tag));
        check_equal(record.status, other_status, $sformatf(
                    "%s: record status of tag %0d", what, record.tag));
        other_seen = 1;
      end
    end else if (get("STATUS.HELD", status) == 1) begin
      pass = get("STATUS.PASS", status);
      if (get("STATUS.SLOT", status) == model_slot) begin
        model_compare(next, pass, what);
        $display("%s: %s pass %s held after %0d cycles", test_name, what, pass_names[pass%11],
                 cycle - pass_start);
        pass_start = cycle;
      end
      command("RESUME");
    end else begin
      wait_cycles(256);
    end
  end
  check(done, $sformatf("%s: job %0d did not end in %0d cycles", what, model_tag, timeout));
  check(other_tag < 0 || other_seen, $sformatf("%s: no record of tag %0d", what, other_tag));
  model_compare(next, 6, what);

  // OUT_SAT is known once the model has run the output pass
  if (done) begin
    check_equal(model_record.status, put("DONE_STATUS.OUT_SAT", tb_chain_out_saturated() > 0),
                {what, ": record status"});
    check_equal(model_record.slot_bad, tb_chain_slot_bad(), {what, ": DONE_SLOT_BAD"});
  end
endtask

// 1,024-point job, then a larger one after CH0_CFG changes between them
task test_sizes(int log2_large);
  tb_job job;
  logic [31:0] value;
  logic [31:0] p0;
  int slot;
  int log2_np;

  log2_np = 9;
  void'($value$plusargs("large=%d", log2_large));
  set_watchdog(4 * (longint'(1) << (log2_large + log2_np)) + 12_000_000);
  memory_timing_default();
  reset_all(8);
  reg_write("CTRL", put("CTRL.STEP", 1));
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.CFG_REJECT", 1));

  p0 = 32'h0000_1000;
  model_setup(0, 10, log2_np, p0);
  job = model_job(0, 10, log2_np, p0);
  submit_expect(job, 0, slot);

  // The ring geometry stays while a job of the channel is queued or active
  channel_enable(0, 0);
  reg_write("CH0_CFG", put("CHn_CFG.LOG2_NR", log2_large) | put("CHn_CFG.LOG2_SLOTS", 10));
  reg_read("CH0_CFG", value);
  check_equal(get("CHn_CFG.LOG2_NR", value), 10, "CH0_CFG.LOG2_NR written with a job queued");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.CFG_REJECT", value), 1, "CFG_REJECT with a job queued");
  clear_irq("CFG_REJECT");
  model_run(slot, job.tag, 64 * (longint'(1) << (10 + log2_np)), "1024-point job");

  p0 = p0 + (1 << log2_np);
  model_setup(0, log2_large, log2_np, p0);
  reg_read("CH0_CFG", value);
  check_equal(get("CHn_CFG.LOG2_NR", value), log2_large, "CH0_CFG.LOG2_NR after the first job");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.CFG_REJECT", value), 0, "CFG_REJECT after the first job");
  job = model_job(0, 10, log2_np, p0);
  submit_expect(job, 9, slot);
  job = model_job(0, log2_large, log2_np, p0);
  submit_expect(job, 0, slot);
  model_run(slot, job.tag, 8 * (longint'(1) << (log2_large + log2_np)),
            $sformatf("%0d-point job", 1 << log2_large));
endtask

// AR and last R handshakes on the port
task count_reads();
  forever begin
    @(posedge clk);
    if (rst_n && arvalid && arready) ar_accepted++;
    if (rst_n && rvalid && rready && rlast) r_bursts_done++;
  end
endtask

// A plain job of channel 0 and the model job of channel 1 behind it
task corner_jobs(int tag, output tb_job plain, output tb_job modelled, output int plain_slot,
                 output int model_slot, input logic [31:0] plain_p0, input logic [31:0] model_p0);
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  small_model_setup(1, model_p0, modelled);
  channel_setup(0, 8, 10, RING0, STATUS0);
  move_release(0, plain_p0);
  channel_enable(0, 1);
  digitizer0.send(make_pulse(0, plain_p0 - 2, 4));
  plain = simple_job(tag, 0, plain_p0, 8, 9);
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.JOB_DONE", 1) | put("IRQ_STATUS.JOB_ERROR", 1));
  submit_expect(plain, 0, plain_slot);
  submit_expect(modelled, 0, model_slot);
endtask

// A read error stops the channel 0 job, the channel 1 job is compared pass by pass
task test_read_error();
  tb_job plain;
  tb_job modelled;
  int plain_slot;
  int model_slot;

  set_watchdog(12_000_000);
  corner_jobs(51, plain, modelled, plain_slot, model_slot, 32'h0000_0200, 32'h0000_3000);
  mem.add_error(plain.work_base + 40'h4000, plain.work_base + 40'h47FF, 1, 0);
  reg_write("CTRL", put("CTRL.STEP", 1));
  for (int i = 0; i < plain.pulses(); i++)
    digitizer0.send(make_pulse(0, plain.p0 + i, 256, 2));
  model_run(model_slot, modelled.tag, 10_000_000, "channel 1 job after a read error", plain.tag,
            put("DONE_STATUS.READ_ERR", 1) | put("DONE_STATUS.ERR_RESP", 2));
  check(mem.read_errors_sent != 0, "no read error response was sent");
  mem.clear_errors();
endtask

// ABORT0 with at least 128 reads outstanding, channel 1 ingest and job carry on
task test_abort_reads();
  tb_job plain;
  tb_job modelled;
  logic [31:0] status;
  longint outstanding;
  longint start;
  int plain_slot;
  int model_slot;
  bit ok;

  set_watchdog(12_000_000);
  fork
    count_reads();
  join_none
  corner_jobs(52, plain, modelled, plain_slot, model_slot, 32'h0000_0200, 32'h0000_3000);
  mem.latency_min = 200;
  mem.ar_stall_pct = 0;
  for (int i = 0; i < plain.pulses(); i++)
    digitizer0.send(make_pulse(0, plain.p0 + i, 256, 2));

  // Pass B of the channel 0 job with the reader at full depth
  start = cycle;
  do begin
    reg_read("STATUS", status);
    wait_cycles(32);
  end while (!(get(
      "STATUS.PASS", status
  ) == 4 && get(
      "STATUS.SLOT", status
  ) == plain_slot) && cycle - start < 4_000_000);
  start = cycle;
  while (ar_accepted - r_bursts_done < 128 && cycle - start < 20_000) @(posedge clk);

  for (int i = 0; i < 64; i++)
    digitizer1.send(make_pulse(1, modelled.p0 + modelled.pulses() + i, modelled.range_cells(), 2));
  command("ABORT0");
  outstanding = ar_accepted - r_bursts_done;
  $display("%s: ABORT0 at cycle %0d with %0d reads outstanding (%0d AR, %0d last R beats)",
           test_name, cycle, outstanding, ar_accepted, r_bursts_done);

  check(outstanding >= 128, $sformatf("ABORT0 with %0d reads outstanding, at least 128 wanted",
                                      outstanding));
  reg_read("STATUS", status);
  check(get("STATUS.PASS", status) == 4 && get("STATUS.SLOT", status) == plain_slot &&
          get("STATUS.DONE_COUNT", status) == 0, $sformatf(
        "ABORT0 did not land in pass B of the channel 0 job, STATUS 0x%08h", status));
  reg_write("CTRL", put("CTRL.STEP", 1));
  model_run(model_slot, modelled.tag, 10_000_000, "channel 1 job after ABORT0", plain.tag, put(
            "DONE_STATUS.ABORTED", 1));
  check_equal(ar_accepted - r_bursts_done, 0, "reads outstanding after both jobs");
  wait_ingest(1, modelled.p0 + modelled.pulses() + 63, 400_000, ok);
endtask

// Hold of the model job at the end of a pass, compared with the model there
task hold_compare(ref int next, input int expected, string what);
  int pass;
  bit ok;
  wait_hold(2_000_000, pass, ok);
  check(ok && pass == expected, $sformatf("%s: held after pass %0d, expected %0d", what, pass,
                                          expected));
  model_compare(next, pass, what);
  $display("%s: %s, pass %s held at cycle %0d", test_name, what, pass_names[pass%11], cycle);
endtask

// UPDATE and RESUME in one CMD write at a hold, UPDATE inside a running pass,
// then SUBMIT and ABORT0 in one CMD write. CMD bits act in the order SUBMIT,
// UPDATE, RESUME, ABORT, and an UPDATE applies from the next pass start only.
task test_update_pass();
  localparam logic [31:0] CentroidWordB = 32'h0CCC_CCCD;  // 0.05 PRF
  localparam logic [31:0] CentroidWordC = 32'hE666_6666;  // -0.1 PRF
  tb_job job;
  tb_job removed;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] result;
  logic [31:0] p0;
  longint start;
  int slot;
  int next;
  int reason;
  bit ok;

  set_watchdog(8_000_000);
  memory_timing_default();
  reset_all(8);
  reg_write("CTRL", put("CTRL.STEP", 1));
  p0 = 32'h0000_4000;
  small_model_setup(0, p0, job);
  submit_expect(job, 0, slot);
  next = 0;
  for (int pass = 1; pass <= 3; pass++) begin
    hold_compare(next, pass, "first set");
    command("RESUME");
  end

  // UPDATE acts before RESUME, so pass C takes the new set
  hold_compare(next, 4, "first set");
  job.geo[3] = CentroidWordB;
  stage_job(job);
  tb_chain_update(int'(CentroidWordB), int'(job.geo[4]), job.azimuth_start);
  reg_write("UPDATE_SLOT", slot);
  reg_write("CMD", put("CMD.UPDATE", 1) | put("CMD.RESUME", 1));
  reg_read("UPDATE_RESULT", result);
  check(get("UPDATE_RESULT.DONE", result) == 1 && get("UPDATE_RESULT.OK", result) == 1, $sformatf(
        "UPDATE with RESUME in one write: UPDATE_RESULT 0x%08h", result));

  // Well inside pass C, so the update must wait for pass D
  start = cycle;
  do begin
    reg_read("STATUS", status);
    wait_cycles(64);
  end while (!(get(
      "STATUS.PASS", status
  ) == 5 && get(
      "STATUS.HELD", status
  ) == 0) && cycle - start < 1_000_000);
  wait_cycles(4000);
  job.geo[3] = CentroidWordC;
  job.azimuth_start += 5;
  stage_job(job);
  update(slot, ok, reason);
  check(ok && reason == 0, $sformatf("UPDATE inside pass C: ok %0d reason %0d", ok, reason));
  reg_read("STATUS", status);
  check(get("STATUS.PASS", status) == 5 && get("STATUS.HELD", status) == 0, $sformatf(
        "UPDATE landed inside pass C, STATUS 0x%08h after it", status));
  hold_compare(next, 5, "second set");
  tb_chain_update(int'(CentroidWordC), int'(job.geo[4]), job.azimuth_start);
  command("RESUME");
  wait_job(job.tag, 2_000_000, record);
  model_compare(next, 6, "third set");
  check_equal(record.status, put("DONE_STATUS.SHIFT_SAT", 32'(tb_chain_get("shift_saturated"))),
              "record status against the model");

  // SUBMIT acts before ABORT0, which removes the job just queued
  removed = model_job(0, job.log2_nr, job.log2_np, p0 + job.pulses() - job.aperture);
  removed.tag = 16'h55;
  stage_job(removed);
  reg_write("CMD", put("CMD.SUBMIT", 1) | put("CMD.ABORT0", 1));
  reg_read("SUBMIT_RESULT", result);
  check(get("SUBMIT_RESULT.DONE", result) == 1 && get("SUBMIT_RESULT.OK", result) == 1, $sformatf(
        "SUBMIT with ABORT0 in one write: SUBMIT_RESULT 0x%08h", result));
  wait_job(removed.tag, 10_000, record);
  check_equal(record.status, put("DONE_STATUS.ABORTED", 1), "record of the job SUBMIT queued");
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUEUE_COUNT", status), 0, "QUEUE_COUNT after SUBMIT and ABORT0");
endtask
