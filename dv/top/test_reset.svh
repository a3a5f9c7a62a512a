// Resets: block and memory together in mid-pass, QUIESCE then the block alone, one-cycle resets

task wait_pass(int pass, int reads, longint timeout, string what);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    reg_read("STATUS", value);
  end while (!(get(
      "STATUS.PASS", value
  ) == pass && mem.reads_in_flight >= reads) && cycle - start < timeout);
  check(cycle - start < timeout, $sformatf(
        "%s: pass %0d with %0d reads not reached", what, pass, reads));
  $display("%s: %s with %0d reads in flight", test_name, what, mem.reads_in_flight);
endtask

// A long pulse keeps tvalid high across the reset
task hold_stream(logic [31:0] count);
  digitizer0.flush();
  digitizer0.send(make_pulse(0, count, 6000));
  while (!tvalid[0]) @(posedge clk);
  wait_cycles(20);
endtask

task reset_channel_setup();
  channel_setup(0, 8, 9, RING0, STATUS0);
  channel_enable(0, 1);
endtask

task check_idle_after_reset(string what);
  logic [31:0] value;
  reg_read("STATUS", value);
  check_equal(value, put("STATUS.IDLE", 1), {what, ": STATUS"});
  reg_read("DONE_TAG", value);
  check_equal(value, 0, {what, ": DONE_TAG"});
  reg_read("CH0_CTRL", value);
  check_equal(value, 0, {what, ": CH0_CTRL"});
  reg_read("CH0_LAST_VALID", value);
  check_equal(value, 0, {what, ": CH0_LAST_VALID"});
endtask

task test_reset();
  tb_job job;
  tb_record_t record;
  logic [31:0] value;
  longint reads_before;
  longint writes_before;
  int slot;
  bit ok;

  set_watchdog(8_000_000);
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  reset_channel_setup();
  digitizer0.send(make_pulse(0, 32'hFFFF_FFF0, 8));

  // Block and memory reset together in pass B
  job = simple_job(40, 0, 0, 8, 8);
  submit_expect(job, 0, slot);
  send_range(0, 0, 256);
  wait_pass(4, 32, 2_000_000, "pass B before the full reset");
  hold_stream(256);
  reset_all(8);
  first_cycle_access("block and memory reset");
  check_idle_after_reset("block and memory reset");

  // The block runs a job after it
  reset_channel_setup();
  job = simple_job(41, 0, 0, 8, 8);
  submit_expect(job, 0, slot);
  send_range(0, 0, 300);
  expect_record(41, 0, "job after the full reset");

  // QUIESCE stalls a job in mid-pass, and clearing it lets the job go on
  job = simple_job(42, 0, 224, 8, 8);
  submit_expect(job, 0, slot);
  send_range(0, 300, 180);
  wait_pass(4, 64, 2_000_000, "pass B before QUIESCE");
  reg_write("CTRL", put("CTRL.QUIESCE", 1));
  wait_field("STATUS.QUIESCED", 1, 100_000, "QUIESCE in pass B", ok);
  check(mem.outstanding() == 0, $sformatf(
        "%0d transactions outstanding with QUIESCED set", mem.outstanding()));
  reads_before  = mem.ar_count;
  writes_before = mem.aw_count;
  wait_cycles(2000);
  check(mem.ar_count == reads_before && mem.aw_count == writes_before,
        "new AR or AW while quiesced");
  reg_write("CTRL", 0);
  expect_record(42, 0, "job stalled by QUIESCE");

  // QUIESCE, then the block alone is reset in mid-pass
  job = simple_job(43, 0, 448, 8, 8);
  submit_expect(job, 0, slot);
  send_range(0, 480, 224);
  wait_pass(4, 64, 2_000_000, "pass B before QUIESCE and block reset");
  reg_write("CTRL", put("CTRL.QUIESCE", 1));
  wait_field("STATUS.QUIESCED", 1, 100_000, "QUIESCE before the block reset", ok);
  hold_stream(704);
  reset_block(8);
  first_cycle_access("block reset after QUIESCE");
  check_idle_after_reset("block reset after QUIESCE");

  // The block runs a job after it, with the memory left as it was
  reset_channel_setup();
  job = simple_job(44, 0, 0, 8, 8);
  submit_expect(job, 0, slot);
  send_range(0, 0, 300);
  expect_record(44, 0, "job after the block reset");
endtask

// Clock edges that sampled rst_n low, counted by reset_edges_watch
int reset_edges;

task reset_edges_watch(int cycles);
  reset_edges = 0;
  fork
    repeat (cycles) begin
      @(posedge clk);
      if (!rst_n) reset_edges++;
    end
  join_none
endtask

// Reset clears every statistics value of a channel
task stats_cleared(int channel, string what);
  tb_stats_t stats;
  string prefix;
  prefix = $sformatf("%s ch%0d", what, channel);
  read_stats(channel, stats);
  check_equal(stats.pulses, 0, {prefix, " PULSES"});
  check_equal(stats.samples, 0, {prefix, " SAMPLES"});
  check_equal(stats.gap_events, 0, {prefix, " GAP_EVENTS"});
  check_equal(stats.gap_pulses, 0, {prefix, " GAP_PULSES"});
  check_equal(stats.gap_first, 0, {prefix, " GAP_FIRST"});
  check_equal(stats.duplicates, 0, {prefix, " DUPLICATES"});
  check_equal(stats.resyncs, 0, {prefix, " RESYNCS"});
  check_equal(stats.short_pulses, 0, {prefix, " SHORT"});
  check_equal(stats.long_pulses, 0, {prefix, " LONG"});
  check_equal(stats.overflows, 0, {prefix, " OVERFLOWS"});
  check_equal(stats.write_errors, 0, {prefix, " WRITE_ERRORS"});
  check_equal(stats.last_count, 0, {prefix, " LAST_COUNT"});
  check_equal(stats.last_valid, 0, {prefix, " LAST_VALID"});
  check_equal(stats.sum_i, 0, {prefix, " SUM_I"});
  check_equal(stats.sum_q, 0, {prefix, " SUM_Q"});
  check_equal(stats.power, 0, {prefix, " POWER"});
endtask

// Both channels of ingest as test-top-ingest configures them
task reset_ingest_setup();
  ingest_fresh(0);
  ingest_fresh(1);
  ingest_configure(0, 8, 6, RING0, STATUS0, 8, 4);
  ingest_configure(1, 9, 5, RING1, STATUS1, 64, 16);
endtask

// rst_n low for exactly one cycle while GAP_EVENTS, RESYNCS, OVERFLOWS and
// WRITE_ERRORS of both channels are non-zero, with a pulse stalled on the
// channel 0 port and one streaming on channel 1. Every statistics value must
// read 0 afterwards, and both channels then take traffic again as the ingest
// model has it.
task test_reset_counters();
  tb_pulse pulse;
  int slot;
  bit ok;

  set_watchdog(2_000_000);
  memory_timing_default();
  reset_all(8);
  reset_ingest_setup();
  ingest_release(0, 100);
  ingest_release(1, 32'h0002_0000);
  channel_enable(0, 1);
  channel_enable(1, 1);
  stream(0, make_pulse(0, 99, 16));
  stream(1, make_pulse(1, 32'h0001_FFFF, 16));

  // Channel 0: a gap, a write error on the slot of 104, a resynchronization
  // to 130, then 170, which also lies past the 64 slots above the floor
  slot = 104 % 64;
  mem.add_error(RING0 + slot * 1024, RING0 + slot * 1024 + 1023, 0, 1);
  ingest_model[0].error_slot[slot] = 1;
  stream_range(0, 100, 2, 256);
  stream_range(0, 104, 2, 256, 10);
  stream_range(0, 130, 2, 256);
  stream(0, make_pulse(0, 170, 256));

  // Channel 1: the same events with its own gap limit and 32 slots
  slot = 6;
  mem.add_error(RING1 + slot * 2048, RING1 + slot * 2048 + 2047, 0, 1);
  ingest_model[1].error_slot[slot] = 1;
  stream_range(1, 32'h0002_0000, 2, 512);
  stream_range(1, 32'h0002_0005, 2, 512, 10);
  stream_range(1, 32'h0002_0100, 2, 512);

  wait_ingest(0, 170, 200_000, ok);
  wait_ingest(1, 32'h0002_0101, 200_000, ok);
  mem.clear_errors();
  ingest_model[0].error_slot.delete();
  ingest_model[1].error_slot.delete();
  for (int channel = 0; channel < 2; channel++) begin
    ingest_compare(channel, "before the one-cycle reset");
    check(ingest_model[channel].gap_events != 0 && ingest_model[channel].resyncs != 0 &&
            ingest_model[channel].overflows != 0 && ingest_model[channel].write_errors != 0,
          $sformatf("ch%0d: the model counts every event before the reset", channel));
  end

  // The reset, with a burst of each channel on its way
  pulse = make_pulse(0, 171, 256);
  pulse.stall_at = 60;
  pulse.stall_cycles = 2000;
  digitizer0.send(pulse);
  digitizer1.send(make_pulse(1, 32'h0002_0102, 3000));
  wait_cycles(300);
  $display("%s: one-cycle reset at cycle %0d", test_name, cycle);
  reset_edges_watch(4);
  reset_all(1);
  first_cycle_access("one-cycle reset");
  wait_cycles(4);
  check_equal(reset_edges, 1, "clock edges with rst_n low");
  stats_cleared(0, "after the one-cycle reset");
  stats_cleared(1, "after the one-cycle reset");

  // Traffic again, with a gap on each channel
  while (!digitizer0.idle() || !digitizer1.idle()) wait_cycles(16);
  reset_ingest_setup();
  channel_enable(0, 1);
  channel_enable(1, 1);
  stream(0, make_pulse(0, 32'hDEAD_0000, 16));
  stream(1, make_pulse(1, 32'hDEAD_0000, 16));
  stream_range(0, 0, 3, 256, 10);
  stream_range(0, 5, 3, 200);
  stream_range(1, 0, 2, 512, 10);
  stream_range(1, 4, 2, 600);
  wait_ingest(0, 7, 200_000, ok);
  wait_ingest(1, 5, 200_000, ok);
  ingest_compare(0, "after the one-cycle reset");
  ingest_compare(1, "after the one-cycle reset");
endtask
