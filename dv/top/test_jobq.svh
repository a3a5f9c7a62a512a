// Job queue with its parameter sets in RAM: completion records, SUBMIT and
// UPDATE copies, pass-start loads and the interlocks between them

tb_record_t jobq_records[$];

// Copies and loads of the sequencer, stamped with the port monitor's cycle
// numbers. A cycle is numbered by the clock edge that ends it, as
// apb_write_cycle numbers an access phase, so a CMD write whose access phase
// is cycle a has its request cycle at a + 1.
longint load_ask_cycle;
longint load_grant_cycle;
longint load_cancel_cycle;
longint copy_grant_cycle;
longint copy_last_cycle;
longint reset_rise_cycle;
longint apb_done_cycle;
longint write_done_cycle;
int load_grants;
bit seq_watching;

task seq_watch();
  bit asked;
  bit in_reset;
  if (seq_watching) return;
  seq_watching = 1;
  fork
    forever begin
      @(negedge clk);
      if (dut.u_seq.load_req && !asked) load_ask_cycle = monitor_cycle + 1;
      asked = dut.u_seq.load_req;
      if (dut.u_seq.load_grant) begin
        load_grant_cycle = monitor_cycle + 1;
        load_grants++;
      end
      if (dut.u_seq.load_cancel) load_cancel_cycle = monitor_cycle + 1;
      if (dut.u_seq.copy_grant) copy_grant_cycle = monitor_cycle + 1;
      if (dut.u_seq.copy_last) copy_last_cycle = monitor_cycle + 1;
      if (psel && penable && pready) apb_done_cycle = monitor_cycle + 1;
      if (psel && penable && pready && pwrite) write_done_cycle = monitor_cycle + 1;
      if (in_reset && rst_n) reset_rise_cycle = monitor_cycle + 1;
      in_reset = !rst_n;
    end
  join_none
endtask

// Request cycle of the latest APB write. The stamps are taken at the falling
// edge, because apb_write_cycle of the port monitor may not have moved yet
// when a write task returns at the rising edge.
function longint request_cycle();
  return write_done_cycle + 1;
endfunction

// Filler job that waits for a segment that never comes
function tb_job jobq_filler(int tag, int channel, int index);
  tb_job job;
  job = meet_job(tag, 32'h0010_0000 + 32'h1000 * index);
  job.channel = channel;
  job.work_base += 40'h0800_0000 * (index + 1);
  return job;
endfunction

// Records until expected have arrived, then none may follow
task jobq_collect(int expected, longint timeout, string what);
  tb_record_t record;
  logic [31:0] status;
  longint start;
  start = cycle;
  jobq_records.delete();
  while (jobq_records.size() < expected && cycle - start < timeout) begin
    reg_read("STATUS", status);
    if (get("STATUS.DONE_COUNT", status) != 0) begin
      pop_record(record);
      check(record.valid, $sformatf("%s: record %0d shown without VALID", what,
                                    jobq_records.size()));
      jobq_records.push_back(record);
    end else begin
      wait_cycles(32);
    end
  end
  check(jobq_records.size() == expected, $sformatf("%s: %0d records, expected %0d", what,
                                                   jobq_records.size(), expected));
  wait_cycles(500);
  reg_read("STATUS", status);
  check_equal(get("STATUS.DONE_COUNT", status), 0, {what, ": DONE_COUNT after the records"});
  reg_read("DONE_TAG", status);
  check_equal(get("DONE_TAG.VALID", status), 0, {what, ": DONE_TAG.VALID after the records"});
endtask

// Collected records against tags and statuses in order
task jobq_expect(int tags[$], logic [31:0] statuses[$], string what);
  for (int i = 0; i < tags.size() && i < jobq_records.size(); i++) begin
    check(jobq_records[i].tag == tags[i] && jobq_records[i].status == statuses[i], $sformatf(
          "%s: record %0d is tag 0x%0h status 0x%0h, expected tag 0x%0h status 0x%0h", what, i,
          jobq_records[i].tag, jobq_records[i].status, tags[i], statuses[i]));
  end
endtask

function logic [31:0] aborted();
  return put("DONE_STATUS.ABORTED", 1);
endfunction

function int reason_code(string name);
  int value;
  if (tb_reg_constant({"RSN_", name}, value) != 0) begin
    check(0, $sformatf("register header has no LIP_RSN_%s", name));
    return -1;
  end
  return value;
endfunction

// Scenes whose chirp and aperture fit a 256 x 256 job: the RD strip with a
// short pulse, and the X-band CS strip
localparam int ShortPulse = 5;

// Model job of channel 0 at 256 x 256 and its segment in the ring
task jobq_model_setup(logic [31:0] p0, output tb_job job);
  if (Build == 0) begin
    tb_chain_variant(ShortPulse);
    model_setup(0, 8, 8, p0);
    job = model_job(0, 8, 8, p0);
  end else begin
    if (cs_setup(1, 1, 8, p0, 1) != 0) check(0, "model setup failed");
    job = cs_chain_job(0, 8, p0);
    cs_ingest_segment(8, p0, 1);
  end
endtask

// The same model job with its segment still to be streamed, for a job that
// is submitted before ingest has its segment
task jobq_model_prepare(logic [31:0] p0, output tb_job job);
  if (Build == 0) begin
    tb_chain_variant(ShortPulse);
    if (tb_chain_setup(1, 0, 0, 8, 8, 9, p0, RING0, STATUS0, WORK + ModelOffset,
                       OUTPUT + ModelOffset, TABLES + ModelOffset, seed) != 0)
      check(0, "model setup failed");
    job = model_job(0, 8, 8, p0);
  end else begin
    if (cs_setup(1, 0, 8, p0, 1) != 0) check(0, "model setup failed");
    job = cs_chain_job(0, 8, p0);
  end
  channel_setup(0, 8, 9, RING0, STATUS0);
  move_release(0, p0);
endtask

// Scene rows of the prepared job through the digitizer
task jobq_model_stream(logic [31:0] p0);
  tb_pulse pulse;
  channel_enable(0, 1);
  digitizer0.send(make_pulse(0, p0 - 2, 4));
  for (int row = 0; row < 256; row++) begin
    pulse = make_pulse(0, p0 + row, 256, 2);
    pulse.scene_row = row;
    digitizer0.send(pulse);
  end
  for (int row = 256; row < 260; row++) digitizer0.send(make_pulse(0, p0 + row, 0));
endtask

function int program_pass(int index);
  return Build == 0 ? rd_program[index] : cs_program[index];
endfunction

function int program_length();
  return Build == 0 ? 6 : 4;
endfunction

function logic [31:0] model_status();
  logic [31:0] status;
  status = put("DONE_STATUS.OUT_SAT", tb_chain_out_saturated() > 0);
  if (Build == 0) status |= put("DONE_STATUS.SHIFT_SAT", 32'(tb_chain_get("shift_saturated")));
  return status;
endfunction

// Model passes up to a pass of the program, the last of them compared
task jobq_compare_to(ref int next, input int pass, string what);
  longint mismatches;
  while (next < program_length()) begin
    mismatches = tb_chain_pass(program_pass(next), program_pass(next) == pass);
    check(mismatches == 0, $sformatf("%s, pass %s: %0d words differ from the model", what,
                                     pass_names[program_pass(next)], mismatches));
    next++;
    if (program_pass(next - 1) == pass) return;
  end
endtask

// With STEP set, every pass of the model job against the model at its
// hold, other jobs' holds resumed, until the model job's record
task jobq_model_run(int slot, int tag, longint timeout, string what);
  tb_record_t record;
  logic [31:0] status;
  longint start;
  int next;
  int pass;
  bit done;
  start = cycle;
  next = 0;
  done = 0;
  while (!done && cycle - start < timeout) begin
    reg_read("STATUS", status);
    if (get("STATUS.DONE_COUNT", status) != 0) begin
      pop_record(record);
      check(record.tag == tag, $sformatf("%s: record of tag 0x%0h, expected 0x%0h", what,
                                         record.tag, tag));
      done = record.tag == tag;
    end else if (get("STATUS.HELD", status) == 1) begin
      pass = get("STATUS.PASS", status);
      if (get("STATUS.SLOT", status) == slot) begin
        check(next < program_length() && pass == program_pass(next), $sformatf(
              "%s: held after pass %0d with %0d passes done", what, pass, next));
        jobq_compare_to(next, pass, what);
      end
      command("RESUME");
    end else begin
      wait_cycles(256);
    end
  end
  check(done, $sformatf("%s: job 0x%0h did not end in %0d cycles", what, tag, timeout));
  if (!done) return;
  while (next < program_length()) jobq_compare_to(next, program_pass(next), what);
  check_equal(record.status, model_status(), {what, ": record status against the model"});
  check_equal(record.slot_bad, tb_chain_slot_bad(), {what, ": DONE_SLOT_BAD against the model"});
endtask

// A decoy set in every queue slot, so that a load that reads a slot before
// its copy has written it runs on a set that the model does not have
task jobq_decoys();
  tb_job job;
  int slot;
  int tags[$];
  logic [31:0] statuses[$];
  for (int i = 0; i < 8; i++) begin
    job = jobq_filler(16'h0700 + i, 1, i);
    job.chirp_length = 64;
    job.aperture = 48;
    job.azimuth_start = 100;
    job.work_base += 40'h0040_0000;
    foreach (job.geo[k]) job.geo[k] = 32'h0123_4567 * (k + 1);
    submit_expect(job, 0, slot);
    tags.push_back(job.tag);
  end

  // Queued decoys end in submission order, then the active one
  void'(tags.pop_front());
  tags.push_back(16'h0700);
  foreach (tags[i]) statuses.push_back(aborted());
  command("ABORT1");
  jobq_collect(8, 200_000, "decoys");
  jobq_expect(tags, statuses, "decoys");
endtask

// SUBMIT with eight jobs queued or active, together with ABORT0 and ABORT1
// in one CMD write, aimed at the cycle a channel 0 job ends. The SUBMIT
// takes the ended job's slot and both ABORTs remove every queued job, the
// new one included, so nine jobs end in one cycle.
task test_nine_records();
  tb_job job;
  tb_job filler;
  tb_job extra;
  logic [31:0] p0;
  logic [31:0] result;
  logic [31:0] status;
  longint base_out;
  longint out_beats;
  int queued[$];
  int tags[$];
  logic [31:0] statuses[$];
  int seen[int];
  int slot;
  int filler_slot;
  int delay;
  int tries;
  int hit;
  int abort_hits;
  int expected;
  bit accepted;
  bit ok;

  set_watchdog(16_000_000);
  meet_channels();
  p0 = 32'h200;
  delay = 0;
  tries = 0;
  hit = -1;
  while (hit != 2 && tries < 8) begin
    job = meet_job(16'h0900 + tries, p0);
    meet_stream(0, Build == 0 ? p0 + 255 : (p0 + 255) | 3);
    out_beats = beats(longint'(job.valid_cells()) * job.out_stride);
    base_out = write_beats_done[3];
    submit_expect(job, 0, slot);
    queued.delete();
    for (int i = 0; i < 7; i++) begin
      filler = jobq_filler(16'h0A00 + 16 * tries + i, i % 2, i);
      submit_expect(filler, 0, filler_slot);
      queued.push_back(filler.tag);
    end
    extra = jobq_filler(16'h0B00 + tries, 0, 7);
    stage_job(extra);

    meet_mark("submit_full");
    abort_hits = meet_table("abort", 2);
    wait_writes(3, base_out + out_beats, -1, 0, 2_000_000, ok);
    repeat (delay) @(negedge clk);
    reg_write("CMD", put("CMD.SUBMIT", 1) | put("CMD.ABORT0", 1) | put("CMD.ABORT1", 1));
    reg_read("SUBMIT_RESULT", result);
    wait_cycles(8);
    hit = meet_offset("submit_full") == 0 ? 2 : -1;
    accepted = get("SUBMIT_RESULT.OK", result);
    $display("%s: try %0d, delay %0d, SUBMIT with both ABORTs %0d cycles from the job end, checker entry %0d, SUBMIT_RESULT 0x%08h",
             test_name, tries, delay, meet_offset("submit_full"), meet_hit("submit_full"), result);
    expected = 8 + accepted;
    jobq_collect(expected, 400_000, "nine records");

    if (hit == 2) begin
      check(meet_hit("submit_full") == 2, "SUBMIT at the job end not counted by the checker");
      check(meet_table("abort", 2) != abort_hits, "ABORT0 missed the job end that SUBMIT met");
      check(accepted && get("SUBMIT_RESULT.SLOT", result) == slot, $sformatf(
            "SUBMIT at the job end: SUBMIT_RESULT 0x%08h, ended job in slot %0d", result, slot));

      // The ended job first, then the removed jobs in submission order
      tags = '{job.tag};
      statuses = '{32'h0};
      foreach (queued[i]) begin
        tags.push_back(queued[i]);
        statuses.push_back(aborted());
      end
      tags.push_back(extra.tag);
      statuses.push_back(aborted());
      jobq_expect(tags, statuses, "nine records");
    end else begin
      // A miss: still one record per job and none lost
      seen.delete();
      foreach (jobq_records[i]) begin
        check(!seen.exists(jobq_records[i].tag), $sformatf(
              "second record of tag 0x%0h", jobq_records[i].tag));
        seen[jobq_records[i].tag] = 1;
        if (jobq_records[i].tag == job.tag)
          check(jobq_records[i].status == 0 || jobq_records[i].status == aborted(), $sformatf(
                "record 0x%08h of the ending job", jobq_records[i].status));
        else
          check_equal(jobq_records[i].status, aborted(), $sformatf(
                      "record of tag 0x%0h", jobq_records[i].tag));
      end
      foreach (queued[i])
        check(seen.exists(queued[i]), $sformatf("no record of tag 0x%0h", queued[i]));
      check(seen.exists(job.tag), "no record of the ending job");
      check(!accepted || seen.exists(extra.tag), "no record of the job SUBMIT took");
    end
    reg_read("STATUS", status);
    check_equal(get("STATUS.QUEUE_COUNT", status), 0, "QUEUE_COUNT after both ABORTs");
    reg_write("IRQ_STATUS", 32'hFFFF_FFFF);
    delay = next_delay(delay, "submit_full", 2);
    p0 = p0 + job.pulses() - job.aperture;
    tries++;
  end
  check(hit == 2, "SUBMIT with both ABORTs missed the job end");
endtask

// Records left unread until SUBMIT is refused for record space, then
// DONE_POP and the same staging bank submitted again
task test_record_full();
  tb_job job;
  int tags[$];
  int first[$];
  logic [31:0] statuses[$];
  logic [31:0] status;
  logic [31:0] result;
  int record_full;
  int queue_full;
  int slot;
  int free_slot;
  int used[int];
  tb_record_t record;

  set_watchdog(4_000_000);
  meet_channels();
  record_full = reason_code("RECORD_FULL");
  queue_full = reason_code("QUEUE_FULL");
  check_equal(record_full, 13, "LIP_RSN_RECORD_FULL");

  // Eight records of aborted channel 1 jobs, then one more
  for (int i = 0; i < 8; i++) begin
    job = jobq_filler(16'h0C00 + i, 1, i);
    submit_expect(job, 0, slot);
    if (i != 0) first.push_back(job.tag);
  end
  first.push_back(16'h0C00);
  command("ABORT1");
  wait_cycles(1000);
  reg_read("STATUS", status);
  check_equal(get("STATUS.DONE_COUNT", status), 8, "DONE_COUNT after the first ABORT1");
  job = jobq_filler(16'h0C08, 1, 0);
  submit_expect(job, 0, slot);
  first.push_back(job.tag);
  command("ABORT1");
  wait_cycles(1000);
  reg_read("STATUS", status);
  check_equal(get("STATUS.DONE_COUNT", status), 9, "DONE_COUNT with nine records unread");
  check_equal(get("STATUS.QUEUE_COUNT", status), 0, "QUEUE_COUNT after both aborts");

  // Seven jobs bring jobs and records to 16
  used.delete();
  for (int i = 0; i < 7; i++) begin
    job = jobq_filler(16'h0C10 + i, 1, i);
    submit_expect(job, 0, slot);
    used[slot] = 1;
  end
  job = jobq_filler(16'h0C17, 1, 7);
  submit_expect(job, record_full, slot);
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUEUE_COUNT", status), 7, "QUEUE_COUNT after RECORD_FULL");
  check_equal(get("STATUS.DONE_COUNT", status), 9, "DONE_COUNT after RECORD_FULL");

  // One record read frees room for the same SUBMIT
  pop_record(record);
  check(record.tag == first[0] && record.status == aborted(), $sformatf(
        "oldest record: tag 0x%0h status 0x%08h", record.tag, record.status));
  void'(first.pop_front());
  command("SUBMIT");
  reg_read("SUBMIT_RESULT", result);
  free_slot = -1;
  for (int i = 0; i < 8; i++) if (!used.exists(i)) free_slot = i;
  check(get("SUBMIT_RESULT.DONE", result) == 1 && get("SUBMIT_RESULT.OK", result) == 1 &&
        get("SUBMIT_RESULT.SLOT", result) == free_slot, $sformatf(
        "SUBMIT again after DONE_POP: SUBMIT_RESULT 0x%08h, free slot %0d", result, free_slot));
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUEUE_COUNT", status), 8, "QUEUE_COUNT after the second SUBMIT");
  check_equal(get("STATUS.DONE_COUNT", status), 8, "DONE_COUNT after the second SUBMIT");

  // Eight jobs and eight records: QUEUE_FULL is checked first
  job = jobq_filler(16'h0C18, 1, 0);
  submit_expect(job, queue_full, slot);

  // Sixteen records waiting and no job
  command("ABORT1");
  wait_cycles(1000);
  reg_read("STATUS", status);
  check_equal(get("STATUS.DONE_COUNT", status), 16, "DONE_COUNT with sixteen records");
  check_equal(get("STATUS.QUEUE_COUNT", status), 0, "QUEUE_COUNT after ABORT1");
  job = jobq_filler(16'h0C19, 1, 1);
  submit_expect(job, record_full, slot);

  // Every record in the order the jobs ended
  tags = first;
  for (int i = 1; i < 8; i++) tags.push_back(16'h0C10 + i);
  tags.push_back(16'h0C10);
  foreach (tags[i]) statuses.push_back(aborted());
  jobq_collect(16, 100_000, "records after RECORD_FULL");
  jobq_expect(tags, statuses, "records after RECORD_FULL");
  submit_expect(job, 0, slot);
  command("ABORT1");
  jobq_collect(1, 100_000, "job after the store is empty");
endtask

// The held access after an accepted SUBMIT with no load running: access
// phase from cycle 2 and complete in cycle 30
localparam int SubmitWaits = 28;
localparam int UpdateWaits = 19;
localparam int BothWaits = 47;
localparam int WaitBound = 73;

task check_waits(longint expected, string what);
  check(last_waits == expected && last_waits <= WaitBound, $sformatf(
        "%s: %0d wait states, expected %0d (bound %0d)", what, last_waits, expected, WaitBound));
endtask

// SUBMIT of a staged job and the held read of its result
task jobq_submit(tb_job job, string what, output int slot, output longint submitted);
  logic [31:0] result;
  stage_job(job);
  command("SUBMIT");
  submitted = write_done_cycle;
  reg_read("SUBMIT_RESULT", result);
  check(get("SUBMIT_RESULT.DONE", result) == 1 && get("SUBMIT_RESULT.OK", result) == 1, $sformatf(
        "%s: SUBMIT_RESULT 0x%08h", what, result));
  slot = get("SUBMIT_RESULT.SLOT", result);
  check_waits(SubmitWaits, {what, ", SUBMIT_RESULT read"});

  // The first load reads the slot only after the copy's last row in cycle 29
  wait_cycles(40);
  check(load_grant_cycle - submitted == 30, $sformatf(
        "%s: first load granted in cycle %0d after the SUBMIT access, expected 30", what,
        load_grant_cycle - submitted));
endtask

// SUBMIT into an empty queue, and the first SUBMIT after a block reset, each
// with every slot holding a decoy set and the job compared with the model
// at every pass
task test_submit_empty();
  tb_job job;
  logic [31:0] p0;
  logic [31:0] result;
  logic [31:0] status;
  longint submitted;
  int slot;
  bit ok;

  set_watchdog(12_000_000);
  seq_watch();
  meet_channels();
  jobq_decoys();
  reg_write("CTRL", put("CTRL.STEP", 1));

  p0 = 32'h0000_4000;
  jobq_model_setup(p0, job);
  job.tag = 16'h0E01;
  jobq_submit(job, "SUBMIT into an empty queue", slot, submitted);
  jobq_model_run(slot, job.tag, 3_000_000, "job submitted into an empty queue");

  // Decoys again, then QUIESCE and the block reset
  jobq_decoys();
  reg_write("CTRL", put("CTRL.QUIESCE", 1));
  wait_field("STATUS.QUIESCED", 1, 100_000, "QUIESCE before the block reset", ok);
  reset_block(8);

  // The staging bank and the channels are reset too, so a SUBMIT in the
  // first cycle is rejected and must leave no wait and no job
  command("SUBMIT");
  check_equal(write_done_cycle, reset_rise_cycle + 1, "SUBMIT access phase after the block reset");
  reg_read("SUBMIT_RESULT", result);
  check_waits(0, "read after a SUBMIT rejected in the first cycle");
  check_equal(result, put("SUBMIT_RESULT.DONE", 1) | put("SUBMIT_RESULT.REASON",
              Build == 0 ? reason_code("BAD_SIZE") : reason_code("MODE_ABSENT")),
              "SUBMIT_RESULT of the staging bank as reset leaves it");
  reg_read("STATUS", status);
  check_equal(status, put("STATUS.IDLE", 1), "STATUS after the rejected SUBMIT");

  // The first job after the reset, submitted before its segment streams in
  p0 = 32'h0000_6000;
  jobq_model_prepare(p0, job);
  job.tag = 16'h0E02;
  reg_write("CTRL", put("CTRL.STEP", 1));
  jobq_submit(job, "first SUBMIT after a block reset", slot, submitted);
  jobq_model_stream(p0);
  jobq_model_run(slot, job.tag, 4_000_000, "first job after a block reset");
endtask

// UPDATE of AZ_START aimed one cycle before, in and one cycle after the
// cycle the load of the output pass (D or S3) would be granted, each followed
// at once by the staging writes of another job. The earlier passes are held
// with STEP and compared, and the output pass is compared after the job with
// the AZ_START that the cut-off gives.
task test_update_grant();
  int wanted[$] = '{-1, 1, 0};
  tb_job job;
  tb_job other;
  tb_record_t record;
  logic [31:0] p0;
  logic [31:0] result;
  logic [31:0] value;
  longint base_ct;
  longint total;
  longint requested;
  longint offset;
  longint expected_waits;
  longint ask;
  int old_az;
  int new_az;
  int slot;
  int other_slot;
  int pass;
  int next;
  int delay;
  int tries;
  bit stepped;
  bit reaches;
  bit ok;

  set_watchdog(20_000_000);
  seq_watch();
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  channel_setup(1, 8, 9, RING1, STATUS1);
  delay = 0;
  tries = 0;
  while (wanted.size() != 0 && tries < 10) begin
    p0 = 32'h0000_2000 * (tries + 1);
    jobq_model_setup(p0, job);
    job.tag = 16'h0D00 + tries;
    old_az = job.azimuth_start;
    new_az = old_az + 5;
    base_ct = write_beats_done[2];
    reg_write("CTRL", put("CTRL.STEP", 1));
    submit_expect(job, 0, slot);

    // Held passes up to the one before the output pass. One cycle before
    // and one after the load are reached from the hold before the output
    // pass, whose load is asked in the cycle after the request cycle of
    // RESUME: UPDATE and RESUME in one CMD write, or UPDATE in the write
    // right after RESUME. The load's own cycle is reached only from the end
    // of the pass before it, which runs without a hold.
    stepped = wanted[0] != 0;
    next = 0;
    for (int i = 0; i < program_length() - (stepped ? 1 : 2); i++) begin
      if (i != 0) command("RESUME");
      wait_hold(2_000_000, pass, ok);
      check(ok && pass == program_pass(i), $sformatf("held after pass %0d, expected %0d", pass,
                                                     program_pass(i)));
      jobq_compare_to(next, pass, "passes before the UPDATE");
    end
    reg_write("JOB_AZ_START", new_az);
    reg_write("UPDATE_SLOT", slot);
    reg_write("CTRL", 0);
    if (stepped && wanted[0] < 0) begin
      reg_write("CMD", put("CMD.UPDATE", 1) | put("CMD.RESUME", 1));
    end else if (stepped) begin
      command("RESUME");
      command("UPDATE");
    end else begin
      command("RESUME");

      // The end of the pass need not follow its last response. In the CS
      // build the end of S2 is set by its pipeline, whose last line still
      // passes its cells past the valid ones after the valid cells are
      // written, so the gap from the last response to the load moved with
      // the memory's random timing by up to 23 cycles. Every try
      // aimed at the load's own cycle therefore runs this pass on the same
      // memory timing, restarted from one seed in the same cycle after
      // RESUME, and the delay measured in one try holds for the next.
      @(negedge clk);
      mem.timing_restart(64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd1);
      total = base_ct + (Build == 0 ? 3 * beats(longint'(job.valid_cells()) * job.pulses() * 8) :
                         beats(longint'(job.range_cells()) * job.pulses() * 8) +
                         beats(longint'(job.valid_cells()) * job.pulses() * 8));
      wait_writes(2, total, -1, 0, 2_000_000, ok);

      // In the CS build reads of S2 can still be in flight after its last
      // B, so the aim starts from the last response of any kind
      while (mem.outstanding() != 0) @(negedge clk);
      repeat (delay) @(posedge clk);
      command("UPDATE");
    end
    requested = request_cycle();

    // Another job's staging at once, the first write held for the copy
    other = jobq_filler(16'h0D80 + tries, 1, tries % 8);
    other.azimuth_start = 77;
    foreach (other.geo[k]) other.geo[k] = 32'h5EED_0000 + k;
    reg_write("JOB_CTRL", 32'h0);
    expected_waits = last_waits;
    stage_job(other);
    reg_read("UPDATE_RESULT", result);
    check(get("UPDATE_RESULT.DONE", result) == 1 && get("UPDATE_RESULT.OK", result) == 1,
          $sformatf("UPDATE_RESULT 0x%08h", result));
    wait_job(job.tag, 2_000_000, record);
    mem.timing_release();

    // The cut-off: a load granted after the request cycle takes the update
    ask = load_ask_cycle;
    offset = requested - ask;
    reaches = offset < 0;
    $display("%s: try %0d, %s, UPDATE request %0d cycles from the output pass load, first staging write waited %0d",
             test_name, tries, stepped ? "from the hold" : $sformatf("delay %0d", delay), offset,
             expected_waits);
    last_waits = expected_waits;
    if (offset < 0) check_waits(UpdateWaits, "staging write after an UPDATE ahead of the load");
    else if (offset < 27) check_waits(45 - offset, "staging write after an UPDATE behind the load");
    else check_waits(UpdateWaits, "staging write after an UPDATE past the load");

    while (next < program_length() - 1)
      jobq_compare_to(next, program_pass(next), "pass before the output pass");
    tb_chain_update(int'(job.geo[3]), int'(job.geo[4]), reaches ? new_az : old_az);
    jobq_compare_to(next, program_pass(program_length() - 1), $sformatf(
                    "output pass with the AZ_START of the %s set", reaches ? "new" : "old"));
    check_equal(record.status, model_status(), "record status against the model");

    // The held staging writes landed, and the other job is taken as staged
    reg_read("JOB_AZ_START", value);
    check_equal(value, other.azimuth_start, "JOB_AZ_START of the other job");
    for (int k = 0; k < 32; k += 7) begin
      reg_read($sformatf("JOB_GEO%0d", k), value);
      check_equal(value, other.geo[k], $sformatf("JOB_GEO%0d of the other job", k));
    end
    submit_expect(other, 0, other_slot);
    command("ABORT1");
    jobq_collect(1, 200_000, "other job");
    check(jobq_records.size() == 1 && jobq_records[0].tag == other.tag &&
          jobq_records[0].status == aborted(), "record of the other job");

    foreach (wanted[i]) begin
      if (wanted[i] == offset) begin
        wanted.delete(i);
        break;
      end
    end
    if (!stepped) begin
      delay = delay - int'(offset);
      if (delay < 0 || delay > 1000) delay = 0;
    end
    reg_write("IRQ_STATUS", 32'hFFFF_FFFF);
    tries++;
  end
  check(wanted.size() == 0, $sformatf("%0d of the aimed UPDATE cycles missed", wanted.size()));
endtask

// ABORT0 aimed at each cycle of the first load of a channel 0 job, from
// the cycle before the load would be granted to the cycle before its pass
// would start. A channel 1 job ahead of it waits for its segment and is
// stopped by ABORT1, and the channel 0 job's load is asked once that job has
// ended. Every try ends with one record per job and no memory traffic, and a
// normal job runs after the loop.
task test_abort_load();
  tb_job blocker;
  tb_job target;
  tb_job job;
  tb_record_t record;
  logic [31:0] status;
  longint first_request;
  longint requested;
  longint offset;
  longint ask_distance;
  longint reads;
  longint writes;
  longint start;
  int wanted[$];
  int slot;
  int delay;
  int tries;
  int misses;
  bit asked;

  set_watchdog(8_000_000);
  seq_watch();
  meet_channels();
  for (int k = -1; k <= 28; k++) wanted.push_back(k);
  ask_distance = -1;
  tries = 0;
  misses = 0;
  while (wanted.size() != 0 && tries < 60) begin
    blocker = jobq_filler(16'h1000 + tries, 1, 0);
    target = jobq_filler(16'h1100 + tries, 0, 1);
    submit_expect(blocker, 0, slot);
    submit_expect(target, 0, slot);

    // The channel 1 job has run its first pass and waits for its raw pass
    start = cycle;
    do begin
      wait_cycles(64);
      reg_read("STATUS", status);
    end while (get("STATUS.PASS", status) != (Build == 0 ? 2 : 8) && cycle - start < 400_000);
    wait_cycles(500);
    reads = mem.ar_count;
    writes = mem.aw_count;

    // The first try finds how long after ABORT1 the load is asked
    delay = ask_distance < 0 ? 60 : int'(wanted[0] + ask_distance - 2);
    if (delay < 0) begin
      reg_write("CMD", put("CMD.ABORT1", 1) | put("CMD.ABORT0", 1));
      check_waits(0, "CMD write of ABORT1 and ABORT0");
      first_request = request_cycle();
    end else begin
      command("ABORT1");
      check_waits(0, "CMD write of ABORT1");
      first_request = request_cycle();
      repeat (delay) @(posedge clk);
      command("ABORT0");
      check_waits(0, "CMD write of ABORT0");
    end
    requested = request_cycle();
    jobq_collect(2, 100_000, "ABORT of a channel 1 job, then of a loading channel 0 job");
    asked = load_ask_cycle > first_request;
    if (asked) ask_distance = load_ask_cycle - first_request;
    offset = requested - (asked ? load_ask_cycle : first_request + ask_distance);
    $display("%s: try %0d, ABORT0 request %0d cycles after ABORT1, %0d from the load %s",
             test_name, tries, requested - first_request, offset, asked ? "asked" : "not asked");
    if (jobq_records.size() == 2) begin
      check(jobq_records[0].tag == blocker.tag && jobq_records[0].status == aborted(), $sformatf(
            "record 0x%0h, status 0x%08h, of the channel 1 job", jobq_records[0].tag,
            jobq_records[0].status));
      check(jobq_records[1].tag == target.tag && jobq_records[1].status == aborted(), $sformatf(
            "record 0x%0h, status 0x%08h, of the job aborted %0d cycles from its load",
            jobq_records[1].tag, jobq_records[1].status, offset));
    end
    if (offset <= 28) begin
      check(mem.ar_count == reads && mem.aw_count == writes, $sformatf(
            "ABORT %0d cycles from the first load: %0d AR and %0d AW of the job", offset,
            mem.ar_count - reads, mem.aw_count - writes));
    end
    reg_read("STATUS", status);
    check_equal(get("STATUS.QUEUE_COUNT", status), 0, "QUEUE_COUNT after both ABORTs");
    misses = ask_distance >= 0 && wanted[0] != offset ? misses + 1 : 0;
    foreach (wanted[i]) begin
      if (wanted[i] == offset) begin
        wanted.delete(i);
        break;
      end
    end
    if (misses == 3) begin
      check(0, $sformatf("ABORT0 %0d cycles from the first load missed three times", wanted[0]));
      void'(wanted.pop_front());
      misses = 0;
    end
    reg_write("IRQ_STATUS", 32'hFFFF_FFFF);
    tries++;
  end
  check(wanted.size() == 0, $sformatf("%0d cycles of the first load missed, first %0d",
                                      wanted.size(), wanted.size() != 0 ? wanted[0] : 0));

  // The queue after the loop
  job = meet_job(16'h1200, 32'h200);
  meet_stream(0, Build == 0 ? 32'h200 + 255 : (32'h200 + 255) | 3);
  submit_expect(job, 0, slot);
  wait_job(job.tag, 2_000_000, record);
  check_equal(record.status, 0, "record of the job after the ABORT loop");
endtask

// Accesses held by copies: reads and writes after SUBMIT, after SUBMIT and
// UPDATE in one CMD write, after UPDATE alone and after an UPDATE whose copy
// waits for a load, against the wait the specification gives and the data
// they must return or leave
task test_copy_wait();
  tb_job job;
  tb_job filler;
  tb_record_t record;
  logic [31:0] result;
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] p0;
  longint submitted;
  longint resumed;
  int used[int];
  int slot;
  int queued_slot;
  int free_slot;
  int pass;
  int next;
  int new_az;
  bit ok;

  set_watchdog(8_000_000);
  seq_watch();
  meet_channels();

  // Channel 1 jobs that never get their segment, so no load runs later
  filler = jobq_filler(16'h1300, 1, 0);
  jobq_submit(filler, "SUBMIT into an idle queue", slot, submitted);
  used[slot] = 1;
  wait_cycles(5000);

  filler = jobq_filler(16'h1301, 1, 1);
  stage_job(filler);
  command("SUBMIT");
  reg_read("ID", value);
  check_waits(SubmitWaits, "ID read after SUBMIT");
  check_equal(value, 32'h4C49_5046, "ID read after SUBMIT");
  reg_read("SUBMIT_RESULT", result);
  check_waits(0, "second read after SUBMIT");
  check(get("SUBMIT_RESULT.OK", result) == 1, $sformatf("SUBMIT_RESULT 0x%08h", result));
  queued_slot = get("SUBMIT_RESULT.SLOT", result);
  used[queued_slot] = 1;

  filler = jobq_filler(16'h1302, 1, 2);
  stage_job(filler);
  command("SUBMIT");
  reg_write("JOB_P0", 32'h0ABC_0000);
  check_waits(SubmitWaits, "JOB_P0 write after SUBMIT");
  reg_read("JOB_P0", value);
  check_waits(0, "JOB_P0 read after the held write");
  check_equal(value, 32'h0ABC_0000, "JOB_P0 written while held");
  reg_read("SUBMIT_RESULT", result);
  check(get("SUBMIT_RESULT.OK", result) == 1, $sformatf("SUBMIT_RESULT 0x%08h", result));
  used[get("SUBMIT_RESULT.SLOT", result)] = 1;

  // SUBMIT and UPDATE in one write, then UPDATE alone
  filler = jobq_filler(16'h1303, 1, 3);
  stage_job(filler);
  reg_write("UPDATE_SLOT", queued_slot);
  reg_write("CMD", put("CMD.SUBMIT", 1) | put("CMD.UPDATE", 1));
  reg_read("UPDATE_RESULT", result);
  check_waits(BothWaits, "UPDATE_RESULT read after SUBMIT and UPDATE");
  check(get("UPDATE_RESULT.DONE", result) == 1 && get("UPDATE_RESULT.OK", result) == 1,
        $sformatf("UPDATE_RESULT 0x%08h", result));
  reg_read("SUBMIT_RESULT", result);
  check(get("SUBMIT_RESULT.OK", result) == 1, $sformatf("SUBMIT_RESULT 0x%08h", result));
  used[get("SUBMIT_RESULT.SLOT", result)] = 1;
  command("UPDATE");
  reg_read("STATUS", status);
  check_waits(UpdateWaits, "STATUS read after UPDATE");
  check_equal(get("STATUS.QUEUE_COUNT", status), 4, "QUEUE_COUNT read after UPDATE");

  // Rejected requests hold nothing
  free_slot = 0;
  while (used.exists(free_slot)) free_slot++;
  reg_write("UPDATE_SLOT", free_slot);
  command("UPDATE");
  reg_read("UPDATE_RESULT", result);
  check_waits(0, "read after an UPDATE of an empty slot");
  check_equal(get("UPDATE_RESULT.REASON", result), reason_code("NO_JOB"), "UPDATE of an empty slot");
  reg_write("JOB_SIZE", 0);
  command("SUBMIT");
  reg_read("SUBMIT_RESULT", result);
  check_waits(0, "read after a rejected SUBMIT");
  check_equal(get("SUBMIT_RESULT.REASON", result), reason_code("BAD_SIZE"), "SUBMIT of size 0");
  command("ABORT1");
  jobq_collect(4, 200_000, "channel 1 jobs");

  // A model job: a staging write held by its SUBMIT copy must not reach its
  // set, and at the hold before the filter pass an UPDATE behind the load of
  // that pass reaches the output pass, while the write held by its copy
  // does not
  p0 = 32'h0000_4000;
  jobq_model_setup(p0, job);
  job.tag = 16'h1310;
  reg_write("CTRL", put("CTRL.STEP", 1));
  stage_job(job);
  command("SUBMIT");
  reg_write("JOB_GEO3", ~job.geo[3]);
  check_waits(SubmitWaits, "JOB_GEO3 write after the model job's SUBMIT");
  reg_read("SUBMIT_RESULT", result);
  check(get("SUBMIT_RESULT.OK", result) == 1, $sformatf("SUBMIT_RESULT 0x%08h", result));
  slot = get("SUBMIT_RESULT.SLOT", result);
  reg_write("JOB_GEO3", job.geo[3]);
  new_az = job.azimuth_start + 5;

  next = 0;
  for (int i = 0; i < program_length() - 1; i++) begin
    wait_hold(2_000_000, pass, ok);
    check(ok && pass == program_pass(i), $sformatf("held after pass %0d, expected %0d", pass,
                                                   program_pass(i)));
    jobq_compare_to(next, pass, "model job under held accesses");
    if (i != program_length() - 3) begin
      command("RESUME");
      continue;
    end
    reg_write("JOB_AZ_START", new_az);
    reg_write("UPDATE_SLOT", slot);
    command("RESUME");
    resumed = write_done_cycle;
    command("UPDATE");
    reg_write("JOB_AZ_START", 32'h33);
    check_waits(44, "JOB_AZ_START write after an UPDATE granted behind a load");
    check_equal(load_grant_cycle - resumed, 2, "load grant after RESUME");
    reg_read("UPDATE_RESULT", result);
    check(get("UPDATE_RESULT.DONE", result) == 1 && get("UPDATE_RESULT.OK", result) == 1,
          $sformatf("UPDATE_RESULT 0x%08h", result));
  end
  wait_job(job.tag, 2_000_000, record);
  tb_chain_update(int'(job.geo[3]), int'(job.geo[4]), new_az);
  jobq_compare_to(next, program_pass(program_length() - 1), "output pass after the UPDATE");
  check_equal(record.status, model_status(), "record status against the model");
endtask

// Reset in the middle of a SUBMIT copy while the access after it is held:
// block and memory together during a pass, then QUIESCE and the block alone.
// A normal job follows, compared with the model.
task test_reset_copy();
  tb_job job;
  tb_job running;
  tb_job filler;
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] p0;
  longint submitted;
  longint reads;
  longint writes;
  int slot;
  bit ok;

  set_watchdog(8_000_000);
  seq_watch();
  for (int round = 0; round < 2; round++) begin
    meet_channels();
    running = meet_job(16'h1400 + round, 32'h200);
    meet_stream(0, Build == 0 ? 32'h200 + 255 : (32'h200 + 255) | 3);
    submit_expect(running, 0, slot);
    wait_pass(Build == 0 ? 4 : 9, 16, 2_000_000, "job under the reset");
    if (round == 1) begin
      reg_write("CTRL", put("CTRL.QUIESCE", 1));
      wait_field("STATUS.QUIESCED", 1, 100_000, "QUIESCE before the block reset", ok);
      check_equal(mem.outstanding(), 0, "transactions outstanding at QUIESCED");
    end
    filler = jobq_filler(16'h1410 + round, 1, round);
    stage_job(filler);
    digitizer0.flush();
    command("SUBMIT");
    submitted = write_done_cycle;
    fork
      if (round == 0) reg_read("ID", value);
      else reg_write("JOB_P0", 32'h0000_5A5A);
      begin
        repeat (12) @(posedge clk);
        if (round == 0) reset_all(8);
        else reset_block(8);
      end
    join
    check(copy_grant_cycle == submitted + 2 && copy_last_cycle < copy_grant_cycle, $sformatf(
          "reset in the copy: copy granted %0d cycles after the SUBMIT access, reset from %0d",
          copy_grant_cycle - submitted, reset_rise_cycle - 8 - submitted));
    check_equal(apb_done_cycle, reset_rise_cycle, "held access completes in the first cycle after reset");
    if (round == 0) begin
      check_equal(value, 32'h4C49_5046, "ID read held across the reset");
    end else begin
      reg_read("JOB_P0", value);
      check_equal(value, 32'h0000_5A5A, "JOB_P0 written in the first cycle after reset");
    end
    reg_read("STATUS", status);
    check_equal(status, put("STATUS.IDLE", 1), "STATUS after a reset in a copy");
    reg_read("DONE_TAG", value);
    check_equal(value, 0, "DONE_TAG after a reset in a copy");
    reg_read("SUBMIT_RESULT", value);
    check_equal(value, 0, "SUBMIT_RESULT after a reset in a copy");
    reads = mem.ar_count;
    writes = mem.aw_count;
    wait_cycles(3000);
    check(mem.ar_count == reads && mem.aw_count == writes, "memory traffic after a reset in a copy");
  end

  // A normal job after the resets
  p0 = 32'h0000_3000;
  jobq_model_prepare(p0, job);
  job.tag = 16'h1420;
  reg_write("CTRL", put("CTRL.STEP", 1));
  jobq_submit(job, "SUBMIT after a reset in a copy", slot, submitted);
  jobq_model_stream(p0);
  jobq_model_run(slot, job.tag, 4_000_000, "job after a reset in a copy");
endtask
