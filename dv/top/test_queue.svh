// Job queue: submission checks, full queue, interleaving, abort and error containment

task send_range(int channel, logic [31:0] first, int count, int length = 256);
  for (int i = 0; i < count; i++) begin
    if (channel == 0) digitizer0.send(make_pulse(channel, first + i, length, 2));
    else digitizer1.send(make_pulse(channel, first + i, length, 2));
  end
endtask

task expect_record(int tag, logic [31:0] status, string what);
  tb_record_t record;
  wait_job(tag, 3_000_000, record);
  check_equal(record.status, status, {what, ": record status"});
  check_equal(record.slot_bad, 0, {what, ": DONE_SLOT_BAD"});
endtask

// Two jobs on one segment must write the same image
task compare_outputs(tb_job first, tb_job second);
  int bad;
  bad = 0;
  for (int index = 0; index < first.valid_cells(); index++) begin
    for (int word = 0; word < 2 * first.output_samples(); word++) begin
      if (tb_mem_read32(
              first.out_base + longint'(index) * first.out_stride + 4 * word
          ) != tb_mem_read32(
              second.out_base + longint'(index) * second.out_stride + 4 * word
          ))
        bad++;
    end
  end
  check(bad == 0, $sformatf(
        "jobs %0d and %0d on one segment differ in %0d output words", first.tag, second.tag, bad));
endtask

task test_queue();
  tb_job job;
  tb_job jobs[$];
  tb_record_t record;
  logic [31:0] value;
  int slot;
  int seen_tags[int];
  bit ok;

  set_watchdog(12_000_000);
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  channel_setup(0, 8, 9, RING0, STATUS0);
  channel_setup(1, 8, 9, RING1, STATUS1);
  channel_enable(0, 1);
  channel_enable(1, 1);
  digitizer0.send(make_pulse(0, 32'hFFFF_FFF0, 8));
  digitizer1.send(make_pulse(1, 32'hFFFF_FFF0, 8));
  move_release(1, 1000);
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.JOB_DONE", 1) | put("IRQ_STATUS.JOB_ERROR", 1));

  // Submission checks, the first failing one gives the reason
  job = simple_job(1, 0, 0, 8, 8);
  job.mode = 1;
  job.log2_np = 7;
  submit_expect(job, 7, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.log2_np = 7;
  submit_expect(job, 2, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.log2_nr = 15;
  submit_expect(job, 2, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.log2_nr = 9;
  submit_expect(job, 9, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.chirp_length = 6;
  submit_expect(job, 3, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.chirp_length = 132;
  submit_expect(job, 3, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.aperture = 12;
  submit_expect(job, 4, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.aperture = 128;
  submit_expect(job, 4, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.azimuth_start = 256;
  submit_expect(job, 10, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.format = 3;
  submit_expect(job, 11, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.work_base += 32;
  submit_expect(job, 5, slot);
  job = simple_job(1, 0, 0, 8, 8);
  job.out_stride = 1728;
  submit_expect(job, 5, slot);
  job = simple_job(2, 1, 500, 8, 8);
  submit_expect(job, 8, slot);
  reg_read("STATUS", value);
  check_equal(get("STATUS.QUEUE_COUNT", value), 0, "QUEUE_COUNT after rejected jobs");

  // Eight jobs waiting for their segments fill the queue
  for (int i = 0; i < 8; i++) begin
    job =
        simple_job(20 + i, i / 4, i < 4 ? 32'h0001_0000 + 256 * i : 32'h0001_0000 + 256 * i, 8, 8);
    submit_expect(job, 0, slot);
  end
  job = simple_job(28, 0, 32'h0002_0000, 8, 8);
  submit_expect(job, 1, slot);
  reg_read("STATUS", value);
  check_equal(get("STATUS.QUEUE_COUNT", value), 8, "QUEUE_COUNT of a full queue");

  // ABORT of each channel removes its jobs with ABORTED records
  command("ABORT0");
  wait_cycles(2000);
  reg_read("STATUS", value);
  check_equal(get("STATUS.QUEUE_COUNT", value), 4, "QUEUE_COUNT after ABORT0");
  command("ABORT1");
  wait_cycles(2000);
  reg_read("STATUS", value);
  check_equal(get("STATUS.QUEUE_COUNT", value), 0, "QUEUE_COUNT after ABORT1");
  check_equal(get("STATUS.DONE_COUNT", value), 8, "DONE_COUNT after both aborts");
  for (int i = 0; i < 8; i++) begin
    pop_record(record);
    check(record.valid && record.status == put("DONE_STATUS.ABORTED", 1), $sformatf(
          "record %0d: valid %0d status 0x%0h", i, record.valid, record.status));
    seen_tags[record.tag] = 1;
  end
  for (int i = 0; i < 8; i++)
    check(seen_tags.exists(20 + i), $sformatf("no record of tag %0d", 20 + i));
  reg_read("CH0_RELEASE", value);
  check_equal(value, 0, "CH0_RELEASE after aborting every job");
  reg_read("CH1_RELEASE", value);
  check_equal(value, 1000, "CH1_RELEASE after aborting every job");

  // Interleaved jobs on one segment, submitted before it is collected
  jobs.delete();
  jobs.push_back(simple_job(30, 0, 0, 8, 8));
  jobs.push_back(simple_job(31, 1, 1000, 8, 8));
  jobs.push_back(simple_job(32, 0, 0, 8, 8));
  mem.watch_low   = RING0;
  mem.watch_high  = RING0 + 512 * 1024 - 1;
  mem.watch_reads = 0;
  foreach (jobs[i]) submit_expect(jobs[i], 0, slot);
  wait_cycles(20_000);
  check(mem.watch_reads == 0, $sformatf(
        "%0d ring reads before the segment was collected", mem.watch_reads));

  // One pulse short of the segment, still no ring read
  send_range(0, 0, 255);
  wait_ingest(0, 254, 200_000, ok);
  check(ok, "segment less its last pulse collected");
  wait_cycles(5000);
  check(mem.watch_reads == 0, $sformatf(
        "%0d ring reads with the last pulse of the segment missing", mem.watch_reads));
  send_range(0, 255, 1);
  send_range(1, 1000, 256);
  send_range(0, 256, 400);
  expect_record(30, 0, "first job on a shared segment");
  expect_record(31, 0, "channel 1 job between them");
  expect_record(32, 0, "second job on a shared segment");
  compare_outputs(jobs[0], jobs[2]);

  // ABORT0 with reads in flight while the channel 1 job waits behind
  jobs.delete();
  jobs.push_back(simple_job(33, 0, 256, 8, 8));
  jobs.push_back(simple_job(34, 1, 1224, 8, 8));
  foreach (jobs[i]) submit_expect(jobs[i], 0, slot);
  send_range(1, 1256, 224);
  do begin
    reg_read("STATUS", value);
  end while (!(get(
      "STATUS.PASS", value
  ) == 4 && mem.reads_in_flight >= 128) && get(
      "STATUS.DONE_COUNT", value
  ) == 0);
  $display("%s: ABORT0 with %0d reads in flight", test_name, mem.reads_in_flight);
  command("ABORT0");
  send_range(1, 1480, 64);
  expect_record(33, put("DONE_STATUS.ABORTED", 1), "aborted job");
  expect_record(34, 0, "channel 1 job after the abort");
  wait_ingest(1, 1543, 200_000, ok);

  // A read error stops only its own job
  jobs.delete();
  jobs.push_back(simple_job(35, 0, 720, 8, 8));
  jobs.push_back(simple_job(36, 1, 1448, 8, 8));
  mem.add_error(jobs[0].work_base + 40'h2000, jobs[0].work_base + 40'h27FF, 1, 0);
  foreach (jobs[i]) submit_expect(jobs[i], 0, slot);
  send_range(0, 720, 256);
  send_range(1, 1544, 160);
  wait_job(35, 3_000_000, record);
  check_equal(get("DONE_STATUS.READ_ERR", record.status), 1, "READ_ERR after a read error");
  check_equal(get("DONE_STATUS.ERR_RESP", record.status), 2, "ERR_RESP after SLVERR");
  check_equal(get("DONE_STATUS.ABORTED", record.status), 0, "ABORTED after a read error");
  check_equal(record.error_address, mem.first_error_address, "DONE_ERR_ADDR");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.JOB_ERROR", value), 1, "JOB_ERROR after a read error");
  mem.clear_errors();
  expect_record(36, 0, "channel 1 job after the read error");

  // HOLD after the raw pass, UPDATE of the held job, then RESUME
  job = simple_job(37, 1, 1672, 8, 8);
  job.hold = 1;
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.HOLD", 1));
  submit_expect(job, 0, slot);
  send_range(1, 1704, 224);
  begin
    int pass;
    int reason;
    wait_irq("HOLD", 2_000_000, ok);
    wait_hold(1000, pass, ok);
    check_equal(pass, 2, "pass held by JOB_CTRL.HOLD");
    reg_read("STATUS", value);
    check_equal(get("STATUS.SLOT", value), slot, "STATUS.SLOT of the held job");
    reg_write("JOB_AZ_START", 20);
    update(slot, ok, reason);
    check(ok && reason == 0, $sformatf("UPDATE of the held job: ok %0d reason %0d", ok, reason));
    clear_irq("HOLD");
    command("RESUME");
  end
  expect_record(37, 0, "job held after its raw pass");
endtask
