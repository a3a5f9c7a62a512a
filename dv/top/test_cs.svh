// CS build against the reference model

int cs_program[4] = '{7, 8, 9, 10};

function tb_job cs_chain_job(int channel, int log2_size, logic [31:0] p0);
  tb_job job;
  job = chain_job(channel, log2_size, p0);
  job.mode = 1;
  job.aux_base = tb_chain_get("aux_base");
  return job;
endfunction

function int cs_setup(int kind, bit preload, int log2_size, logic [31:0] p0, int variant = 0);
  tb_chain_mode(1);
  tb_cs_variant(variant);
  return tb_chain_setup(kind, int'(preload), 0, log2_size, log2_size, log2_size + 1, p0, RING0,
                        STATUS0, WORK, OUTPUT, TABLES, seed);
endfunction

// Every pulse to its port and to the CS ingest model, with the release point
// and pending-job flush count that the block checks it against
task cs_stream(int channel, tb_pulse pulse, logic [31:0] release_point, logic [31:0] flush,
               bit flush_valid);
  if (channel == 0) digitizer0.send(pulse);
  else digitizer1.send(pulse);
  for (int i = 0; i < pulse.length && i < 16384 + 64; i++)
    tb_cs_ingest_sample(channel, i, pulse.sample(i));
  tb_cs_ingest_packet(channel, pulse.count, pulse.length, release_point, flush, int'(flush_valid));
endtask

task cs_ingest_check(int channel, string what);
  tb_stats_t stats;
  longint mismatches;
  read_stats(channel, stats);
  check_equal(stats.duplicates, tb_cs_ingest_stat(channel, "duplicates"), $sformatf(
              "%s ch%0d DUPLICATES", what, channel));
  check_equal(stats.gap_pulses, tb_cs_ingest_stat(channel, "gap_pulses"), $sformatf(
              "%s ch%0d GAP_PULSES", what, channel));
  check_equal(stats.overflows, tb_cs_ingest_stat(channel, "overflows"), $sformatf(
              "%s ch%0d OVERFLOWS", what, channel));
  check_equal(stats.short_pulses, tb_cs_ingest_stat(channel, "short"), $sformatf(
              "%s ch%0d SHORT", what, channel));
  check_equal(stats.long_pulses, tb_cs_ingest_stat(channel, "long"), $sformatf(
              "%s ch%0d LONG", what, channel));
  mismatches = tb_cs_ingest_compare(channel);
  check(mismatches == 0, $sformatf("%s ch%0d: %0d ring and status words differ from the model",
                                   what, channel, mismatches));
endtask

// Segment into the CS ring, from the ports or preloaded. Pulses after the
// segment close its last four-pulse group, so the whole segment reaches memory
// whether or not the job is queued yet.
task cs_ingest_segment(int log2_size, logic [31:0] p0, bit preload);
  bit ok;
  int pulses;
  logic [31:0] last;
  tb_pulse pulse;
  pulses = 1 << log2_size;
  last = p0 + pulses - 1;
  last = last | 3;
  channel_setup(0, log2_size, log2_size + 1, RING0, STATUS0);
  move_release(0, p0);
  channel_enable(0, 1);
  digitizer0.send(make_pulse(0, p0 - 2, 4));
  for (logic [31:0] count = p0; count != last + 1; count++) begin
    if (preload || count - p0 >= pulses) begin
      digitizer0.send(make_pulse(0, count, 0));
    end else begin
      pulse = make_pulse(0, count, pulses, 2);
      pulse.scene_row = int'(count - p0);
      digitizer0.send(pulse);
    end
  end
  wait_ingest(0, last, longint'(pulses) * (4 * pulses + 64) + 100_000, ok);
  check(ok, "segment ingested");
  if (preload) tb_chain_preload();
endtask

// Ingest from the ports into the CS ring layout, byte for byte
task test_cs_ingest();
  tb_pulse pulse;
  tb_job job;
  tb_job blocker;
  tb_record_t record;
  int slot;
  bit ok;

  set_watchdog(8_000_000);
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  for (int channel = 0; channel < 2; channel++) begin
    channel_setup(channel, 8, 9, channel == 0 ? RING0 : RING1, channel == 0 ? STATUS0 : STATUS1);
    void'(tb_cs_ingest_init(channel, 8, 9, channel == 0 ? RING0 : RING1,
                            channel == 0 ? STATUS0 : STATUS1, 64, 16));
  end
  move_release(0, 5942);
  move_release(1, 32'h100);

  // A channel 1 job far ahead keeps the queue from starting, so the channel 0
  // job stays pending. Its P0 is not a multiple of four, and its last pulse
  // (6,197) closes a group early.
  blocker = simple_job(61, 1, 32'h100 + 10000, 8, 8);
  blocker.mode = 1;
  blocker.aux_base = WORK + 40'h9000_0000;
  submit_expect(blocker, 0, slot);
  job = simple_job(60, 0, 5942, 8, 8);
  job.mode = 1;
  job.aux_base = WORK + 40'h8000_0000;
  submit_expect(job, 0, slot);
  for (int channel = 0; channel < 2; channel++) channel_enable(channel, 1);
  digitizer0.send(make_pulse(0, 5930, 4));
  digitizer1.send(make_pulse(1, 32'h0F0, 4));

  // Channel 1 at one sample per cycle throughout. Channel 0 stalls mid-pulse,
  // repeats 5,946, skips 5,950, jumps from 5,951 to 5,954 and then repeats
  // 5,952 to 5,954, has a short and a long pulse, and runs past the ring,
  // so 6,454 and 6,455 drop inside the block of 6,452 and 6,453.
  fork
    begin
      for (int i = 0; i < 520; i++)
        cs_stream(1, make_pulse(1, 32'h100 + i, 256), 32'h100 + 10000, 0, 0);
    end
    begin
      for (logic [31:0] count = 5942; count < 6464; count++) begin
        if (count == 5950) continue;
        pulse = make_pulse(0, count, count == 5961 ? 200 : count == 5966 ? 300 : 256);
        if (count % 7 == 3) begin
          pulse.stall_at = 100 + count % 50;
          pulse.stall_cycles = 40;
        end
        cs_stream(0, pulse, 5942, 6197, 1);
        if (count == 5947) cs_stream(0, make_pulse(0, 5946, 256), 5942, 6197, 1);
        if (count == 5951) cs_stream(0, make_pulse(0, 5954, 256), 5942, 6197, 1);
      end
    end
  join

  wait_ingest(0, 6463, 2_000_000, ok);
  check(ok, "channel 0 finished");
  wait_ingest(1, 32'h100 + 519, 2_000_000, ok);
  check(ok, "channel 1 finished");
  wait_cycles(2000);
  cs_ingest_check(0, "CS ingest");
  cs_ingest_check(1, "CS ingest at peak");

  // With the blocker removed the job reads its segment, in which the gap
  // fills and the short and long pulses are flagged
  command("ABORT1");
  wait_job(61, 100_000, record);
  check_equal(get("DONE_STATUS.ABORTED", record.status), 1, "blocking job aborted");
  wait_job(60, 4_000_000, record);
  check_equal(record.status & 32'h7, 0, "job status");
  check_equal(record.slot_bad, 5, "DONE_SLOT_BAD over three fills, a short and a long pulse");
endtask

// CS chain with a hold after every pass, each boundary compared with the model
task test_cs_chain(int kind, int log2_size, bit preload, int variant = 0);
  tb_job job;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] p0;
  int slot;
  int pass;
  int next;
  longint mismatches;
  longint pass_start;
  longint job_start;
  bit done;

  p0 = 32'd5942;
  set_watchdog(64 * (longint'(1) << (2 * log2_size)) + 2_000_000);
  memory_timing_default();
  reset_all(8);
  if (cs_setup(kind, preload, log2_size, p0, variant) != 0) check(0, "model setup failed");
  job = cs_chain_job(0, log2_size, p0);
  cs_ingest_segment(log2_size, p0, preload);

  reg_write("CTRL", put("CTRL.STEP", 1));
  submit_expect(job, 0, slot);
  job_start = cycle;
  pass_start = cycle;
  next = 0;
  done = 0;
  while (!done && cycle - job_start < watchdog_limit) begin
    reg_read("STATUS", status);
    if (get("STATUS.HELD", status) == 1) begin
      pass = get("STATUS.PASS", status);
      check(next < 4 && pass == cs_program[next%4], $sformatf(
            "pass %0d held after %0d passes", pass, next));
      mismatches = tb_chain_pass(pass, 1);
      check(mismatches == 0, $sformatf(
            "pass %s: %0d words differ from the model", pass_names[pass%11], mismatches));
      $display("%s: pass %s held after %0d cycles", test_name, pass_names[pass%11],
               cycle - pass_start);
      next++;
      pass_start = cycle;
      command("RESUME");
    end else if (get("STATUS.DONE_COUNT", status) != 0) begin
      done = 1;
    end else begin
      wait_cycles(256);
    end
  end
  check(done, "job did not complete");
  while (next < 4) begin
    mismatches = tb_chain_pass(cs_program[next], 1);
    check(mismatches == 0, $sformatf("pass %s after the job: %0d words differ from the model",
                                     pass_names[cs_program[next]], mismatches));
    next++;
  end
  pop_record(record);
  check_equal(record.tag, job.tag, "record tag");
  check_equal(record.status, 0, "record status");
  check_equal(record.slot_bad, tb_chain_slot_bad(), "DONE_SLOT_BAD against the model");
  check(tb_chain_measure(kind == 0) == 0, "image measures");
  check_figures(kind == 0);
endtask

// Preloaded acceptance run: rate of the whole job, then the image exactly
// and its figures against the float64 model
task test_cs_acceptance(int kind);
  tb_job job;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] p0;
  int slot;
  int pass;
  longint pass_start;
  int log2_size;
  longint start;
  longint cycles;
  longint result;
  real cycles_per_pixel;

  log2_size = 11;
  void'($value$plusargs("size=%d", log2_size));
  set_watchdog(16 * (longint'(1) << (2 * log2_size)) + 4_000_000);
  p0 = 32'd5942;
  memory_timing_default();
  reset_all(8);
  if (cs_setup(kind, 1, log2_size, p0) != 0) check(0, "model setup failed");
  job = cs_chain_job(0, log2_size, p0);
  cs_ingest_segment(log2_size, p0, 1);
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.JOB_DONE", 1) | put("IRQ_STATUS.JOB_ERROR", 1));
  submit_expect(job, 0, slot);

  do begin
    reg_read("STATUS", status);
  end while (get("STATUS.PASS", status) == 0 && get("STATUS.DONE_COUNT", status) == 0 &&
             cycle < watchdog_limit);
  start = cycle - 2;
  pass = get("STATUS.PASS", status);
  pass_start = start;
  while (!irq && cycle < watchdog_limit) begin
    wait_cycles(256);
    reg_read("STATUS", status);
    if (get("STATUS.PASS", status) != pass || irq) begin
      $display("%s: pass %s in about %0d cycles, %.3f cycles per pixel", test_name,
               pass_names[pass%11], cycle - pass_start,
               real'(cycle - pass_start) / real'(longint'(1) << (2 * log2_size)));
      pass = get("STATUS.PASS", status);
      pass_start = cycle;
    end
  end
  cycles = cycle - start;
  cycles_per_pixel = real'(cycles) / real'(longint'(1) << (2 * log2_size));
  $display("%s: %0d x %0d CS job in %0d cycles, %.3f cycles per pixel", test_name, 1 << log2_size,
           1 << log2_size, cycles, cycles_per_pixel);
  check(irq && cycles_per_pixel <= CyclesPerPixelMax, $sformatf(
        "%.3f cycles per pixel, limit %.1f", cycles_per_pixel, CyclesPerPixelMax));
  pop_record(record);
  check_equal(record.status, 0, "record status");

  for (int i = 0; i < 4; i++) begin
    result = tb_chain_pass(cs_program[i], i == 3);
    check(result == 0, $sformatf("pass %s: %0d words differ from the model",
                                 pass_names[cs_program[i]], result));
  end
  check(tb_chain_measure(kind == 0) == 0, "image measures");
  check_figures(kind == 0);
endtask

// Abort of channel 0 in S1 with reads in flight while channel 1 streams in,
// then a read error in S2 that stops only its own job
task test_cs_abort();
  tb_job job;
  tb_job other;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] p0;
  int slot;
  longint result;
  bit ok;

  set_watchdog(20_000_000);
  p0 = 32'd5942;
  memory_timing_default();
  reset_all(8);
  if (cs_setup(1, 1, 10, p0) != 0) check(0, "model setup failed");
  job = cs_chain_job(0, 10, p0);
  cs_ingest_segment(10, p0, 1);
  channel_setup(1, 10, 12, RING1, STATUS1);
  void'(tb_cs_ingest_init(1, 10, 12, RING1, STATUS1, 64, 16));
  channel_enable(1, 1);
  digitizer1.send(make_pulse(1, 32'h1FF, 4));

  submit_expect(job, 0, slot);
  fork
    begin
      for (int i = 0; i < 300; i++) cs_stream(1, make_pulse(1, 32'h200 + i, 1024), 0, 0, 0);
    end
    begin
      do begin
        reg_read("STATUS", status);
      end while (!(get("STATUS.PASS", status) == 8 && mem.reads_in_flight >= 128) &&
                 get("STATUS.DONE_COUNT", status) == 0 && cycle < watchdog_limit);
      $display("%s: ABORT0 in S1 with %0d reads in flight", test_name, mem.reads_in_flight);
      check(mem.reads_in_flight >= 128, $sformatf("%0d reads in flight at the abort, at least 128",
                                                  mem.reads_in_flight));
      command("ABORT0");
      wait_job(job.tag, 2_000_000, record);
      check_equal(get("DONE_STATUS.ABORTED", record.status), 1, "ABORTED after ABORT0 in S1");
    end
  join
  wait_ingest(1, 32'h200 + 299, 2_000_000, ok);
  check(ok, "channel 1 finished");
  wait_cycles(2000);
  cs_ingest_check(1, "channel 1 ingest across the abort");

  // The aborted job's raw pass did not complete, so the floor stays
  reg_read(channel_reg(0, "RELEASE"), status);
  check_equal(status, p0, "CH0_RELEASE after ABORT0 in S1");

  // Read error in the aux buffer during S2 of a job on the next segment. A
  // second job of the same segment is queued behind it, with its own aux
  // buffer, because the first one's raw pass releases the segment.
  p0 = p0 + 1024;
  if (cs_setup(1, 1, 10, p0) != 0) check(0, "model setup failed");
  job = cs_chain_job(0, 10, p0);
  other = cs_chain_job(0, 10, p0);
  other.tag = job.tag + 1;
  other.aux_base = job.aux_base + 40'h1000_0000;
  cs_ingest_segment(10, p0, 1);
  mem.add_error(job.aux_base + 40'h4000, job.aux_base + 40'h47FF, 1, 0);
  submit_expect(job, 0, slot);
  submit_expect(other, 0, slot);
  wait_job(job.tag, 10_000_000, record);
  check_equal(get("DONE_STATUS.READ_ERR", record.status), 1, "READ_ERR after a read error in S2");
  check_equal(get("DONE_STATUS.ABORTED", record.status), 0, "ABORTED after a read error");
  check_equal(record.error_address, mem.first_error_address, "DONE_ERR_ADDR");
  mem.clear_errors();

  wait_job(other.tag, 10_000_000, record);
  check_equal(record.status, 0, "job after the read error");
  for (int i = 0; i < 4; i++) begin
    result = tb_chain_pass(cs_program[i], i == 3);
    check(result == 0, $sformatf("job after the read error, pass %s: %0d words differ",
                                 pass_names[cs_program[i]], result));
  end
endtask

// An RD submission on the CS build is rejected and leaves the CS job alone
task test_cs_mode();
  tb_job job;
  tb_job rd_job;
  tb_record_t record;
  logic [31:0] value;
  int slot;
  longint result;

  set_watchdog(20_000_000);
  memory_timing_default();
  reset_all(8);
  reg_read("BUILD", value);
  check_equal(get("BUILD.BUILD", value), 1, "BUILD register of the CS build");
  if (cs_setup(1, 1, 9, 32'd5942, 1) != 0) check(0, "model setup failed");
  job = cs_chain_job(0, 9, 32'd5942);
  cs_ingest_segment(9, 32'd5942, 1);
  submit_expect(job, 0, slot);
  rd_job = cs_chain_job(0, 9, 32'd5942);
  rd_job.mode = 0;
  rd_job.tag = job.tag + 1;
  submit_expect(rd_job, 7, slot);
  wait_job(job.tag, 10_000_000, record);
  check_equal(record.status, 0, "CS job status");
  reg_read("STATUS", value);
  check_equal(get("STATUS.QUEUE_COUNT", value), 0, "queue empty, the RD job never entered it");
  for (int i = 0; i < 4; i++) begin
    result = tb_chain_pass(cs_program[i], i == 3);
    check(result == 0, $sformatf("CS job beside the rejected RD job, pass %s: %0d words differ",
                                 pass_names[cs_program[i]], result));
  end
endtask

// Job submitted with a zero centroid and held after S1, then UPDATE moves the
// centroid to 1.45 PRF (ambiguity 1) and AZ_START before S2
task test_cs_update();
  tb_job job;
  tb_job first;
  tb_record_t record;
  logic [31:0] status;
  int slot;
  int pass;
  int reason;
  longint result;
  bit ok;

  set_watchdog(30_000_000);
  memory_timing_default();
  reset_all(8);
  if (cs_setup(0, 1, 9, 32'd5942, 1) != 0) check(0, "model setup failed");
  job = cs_chain_job(0, 9, 32'd5942);
  cs_ingest_segment(9, 32'd5942, 1);

  first = cs_chain_job(0, 9, 32'd5942);
  first.hold = 1;
  first.azimuth_start = first.aperture / 2;
  for (int i = 3; i <= 4; i++) first.geo[i] = 0;
  for (int i = 11; i <= 14; i++) first.geo[i] = 0;
  check(job.geo[4] == 1, "model job has ambiguity number 1");
  submit_expect(first, 0, slot);
  wait_hold(4_000_000, pass, ok);
  check(ok && pass == 8, $sformatf("hold after S1, seen pass %0d", pass));
  for (int i = 0; i < 2; i++) begin
    result = tb_chain_pass(cs_program[i], 1);
    check(result == 0, $sformatf("pass %s before UPDATE: %0d words differ",
                                 pass_names[cs_program[i]], result));
  end

  stage_job(job);
  update(slot, ok, reason);
  check(ok, $sformatf("UPDATE of the held job, reason %0d", reason));
  command("RESUME");
  wait_job(job.tag, 10_000_000, record);
  check_equal(record.status, 0, "record status after UPDATE");
  for (int i = 2; i < 4; i++) begin
    result = tb_chain_pass(cs_program[i], 1);
    check(result == 0, $sformatf("pass %s after UPDATE: %0d words differ",
                                 pass_names[cs_program[i]], result));
  end
  check(tb_chain_measure(1) == 0, "image measures");
  check_figures(1);
endtask
