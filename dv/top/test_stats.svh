// Ingest statistics through the registers against the C ingest model

task stats_configure(int channel, int log2_nr, int log2_slots, longint ring_base,
                     longint status_base, int gap_limit, int dup_window);
  channel_setup(channel, log2_nr, log2_slots, ring_base, status_base, gap_limit, dup_window);
  tb_ingest_init(channel, log2_nr, log2_slots, ring_base, status_base, gap_limit, dup_window);
endtask

task stats_release(int channel, logic [31:0] point);
  move_release(channel, point);
  tb_ingest_release(channel, point);
endtask

// A pulse that the channel takes goes to the model as well, a discarded one does not
task stats_send(int channel, tb_pulse pulse, bit discarded = 0);
  if (channel == 0) digitizer0.send(pulse);
  else digitizer1.send(pulse);
  if (!discarded) tb_ingest_packet(channel, pulse.count, pulse.length);
endtask

task stats_pulse(int channel, logic [31:0] count, int length, int stall_pct = 0,
                 int stall_at = -1, int stall_cycles = 0);
  tb_pulse pulse;
  pulse = make_pulse(channel, count, length, stall_pct);
  pulse.stall_at = stall_at;
  pulse.stall_cycles = stall_cycles;
  stats_send(channel, pulse);
endtask

task stats_settle(int channel);
  bit ok;
  wait_ingest(channel, 32'(tb_ingest_stat(channel, "LAST_COUNT")), 2_000_000, ok);
endtask

// Every counter exactly, then the ring and slot status words
task stats_compare(int channel, string what);
  tb_stats_t stats;
  longint bad;
  string prefix;
  prefix = $sformatf("%s ch%0d", what, channel);
  read_stats(channel, stats);
  check_equal(stats.pulses, tb_ingest_stat(channel, "PULSES"), {prefix, " PULSES"});
  check_equal(stats.samples, tb_ingest_stat(channel, "SAMPLES"), {prefix, " SAMPLES"});
  check_equal(stats.sum_i, tb_ingest_stat(channel, "SUM_I"), {prefix, " SUM_I"});
  check_equal(stats.sum_q, tb_ingest_stat(channel, "SUM_Q"), {prefix, " SUM_Q"});
  check_equal(stats.power, tb_ingest_stat(channel, "POWER"), {prefix, " POWER"});
  check_equal(stats.gap_events, tb_ingest_stat(channel, "GAP_EVENTS"), {prefix, " GAP_EVENTS"});
  check_equal(stats.gap_pulses, tb_ingest_stat(channel, "GAP_PULSES"), {prefix, " GAP_PULSES"});
  check_equal(stats.gap_first, tb_ingest_stat(channel, "GAP_FIRST"), {prefix, " GAP_FIRST"});
  check_equal(stats.duplicates, tb_ingest_stat(channel, "DUPLICATES"), {prefix, " DUPLICATES"});
  check_equal(stats.resyncs, tb_ingest_stat(channel, "RESYNCS"), {prefix, " RESYNCS"});
  check_equal(stats.short_pulses, tb_ingest_stat(channel, "SHORT"), {prefix, " SHORT"});
  check_equal(stats.long_pulses, tb_ingest_stat(channel, "LONG"), {prefix, " LONG"});
  check_equal(stats.overflows, tb_ingest_stat(channel, "OVERFLOWS"), {prefix, " OVERFLOWS"});
  check_equal(stats.write_errors, tb_ingest_stat(channel, "WRITE_ERRORS"), {
              prefix, " WRITE_ERRORS"});
  check_equal(get("CHn_LAST_VALID.VALID", stats.last_valid), tb_ingest_stat(channel, "LAST_VALID"),
              {prefix, " LAST_VALID"});
  check_equal(stats.last_count, tb_ingest_stat(channel, "LAST_COUNT"), {prefix, " LAST_COUNT"});
  $display("%s: %0d pulses, %0d samples, SUM_I %0d, SUM_Q %0d, POWER %0d, %0d gap pulses",
           prefix, stats.pulses, stats.samples, $signed(stats.sum_i), $signed(stats.sum_q),
           stats.power, stats.gap_pulses);
  bad = tb_ingest_compare(channel);
  check(bad == 0, $sformatf("%s: %0d ring and slot status words differ from the model", prefix,
                            bad));
endtask

// Random pulses: mostly in sequence, some gaps, duplicates and odd lengths
task stats_random(int channel, logic [31:0] first, int count, int range_cells,
                  output logic [31:0] next);
  logic [31:0] pulse_count;
  int length;
  int roll;
  pulse_count = first;
  for (int i = 0; i < count; i++) begin
    roll = $urandom_range(99);
    if (roll < 8) pulse_count += 32'($urandom_range(4, 1));
    else if (roll < 12 && i > 0) pulse_count -= 32'($urandom_range(3, 1));
    roll = $urandom_range(99);
    if (roll < 10) length = $urandom_range(range_cells - 1);
    else if (roll < 20) length = range_cells + $urandom_range(range_cells / 2, 1);
    else length = range_cells;
    if (i == count - 1) length = range_cells;
    if ($urandom_range(9) == 0)
      stats_pulse(channel, pulse_count, length, $urandom_range(40), $urandom_range(length), $urandom_range(300, 1));
    else stats_pulse(channel, pulse_count, length, $urandom_range(30));
    pulse_count++;
  end
  next = pulse_count;
endtask

task test_stats();
  tb_pulse pulse;
  logic [31:0] next0;
  logic [31:0] next1;
  logic [31:0] value;

  set_watchdog(8_000_000);
  memory_timing_default();
  mem.w_stall_pct = 40;
  reset_all(8);
  stats_configure(0, 8, 6, RING0, STATUS0, 8, 4);
  stats_configure(1, 9, 5, RING1, STATUS1, 64, 16);
  stats_release(0, 100);
  stats_release(1, 32'hFFFF_FFF0);
  channel_enable(0, 1);
  channel_enable(1, 1);

  // Channel 0 joins in the middle of a pulse, channel 1 between pulses
  pulse = make_pulse(0, 32'h1234_5678, 150);
  pulse.header = 0;
  stats_send(0, pulse, 1);
  stats_send(1, make_pulse(1, 32'h0000_0005, 512), 1);

  // Channel 0: stalls, short, long and empty pulses, gaps, duplicates, overflow
  stats_pulse(0, 100, 256, 5);
  stats_pulse(0, 101, 256, 30, 128, 200);
  stats_pulse(0, 102, 100);
  stats_pulse(0, 103, 300, 10);
  stats_pulse(0, 104, 0);
  stats_pulse(0, 107, 256);
  stats_pulse(0, 107, 256);
  stats_pulse(0, 105, 17);
  stats_pulse(0, 120, 256, 20);
  stats_pulse(0, 121, 1);
  stats_pulse(0, 200, 256);
  stats_pulse(0, 201, 256);
  stats_pulse(0, 130, 256, 0, 10, 50);
  stats_pulse(0, 131, 256);

  // Channel 1: a count wrap, a gap across it, a large gap, a restart at 0
  stats_pulse(1, 32'hFFFF_FFF8, 512, 20);
  stats_pulse(1, 32'hFFFF_FFF9, 600, 10);
  stats_pulse(1, 32'hFFFF_FFFE, 512);
  stats_pulse(1, 32'h0000_0001, 511, 0, 200, 400);
  stats_pulse(1, 32'h0000_0090, 512);
  stats_pulse(1, 32'h0000_0091, 0);
  stats_pulse(1, 32'h0000_0000, 512, 15);
  stats_pulse(1, 32'h0000_0001, 512);
  stats_settle(0);
  stats_settle(1);
  stats_compare(0, "directed");
  stats_compare(1, "directed");

  // Random traffic on both channels at once, with the release points ahead
  stats_release(0, 132);
  stats_release(1, 2);
  stats_random(0, 132, 48, 256, next0);
  stats_random(1, 2, 24, 512, next1);
  stats_settle(0);
  stats_settle(1);
  stats_compare(0, "random");
  stats_compare(1, "random");

  // Channel 1 disabled: beats are discarded, then the first packet after enable
  $display("%s: channel 1 disabled before count 0x%08h", test_name, next1);
  // The enable bit reaches ingest a few cycles after the write, so the
  // channel is disabled between packets
  channel_enable(1, 0);
  wait_cycles(32);
  stats_send(1, make_pulse(1, next1, 512, 10), 1);
  stats_send(1, make_pulse(1, next1 + 1, 300), 1);
  while (!digitizer1.idle()) wait_cycles(16);
  wait_cycles(100);
  channel_enable(1, 1);
  tb_ingest_unsync(1);
  stats_send(1, make_pulse(1, next1 + 2, 512), 1);
  stats_release(1, next1 + 40);
  stats_pulse(1, next1 + 40, 512, 5);
  stats_pulse(1, next1 + 41, 512);
  stats_release(0, next0);
  stats_random(0, next0, 16, 256, next0);
  stats_settle(0);
  stats_settle(1);
  stats_compare(0, "after channel 1 disable");
  stats_compare(1, "after disable and enable");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.OVERFLOW0", value), 1, "IRQ_STATUS.OVERFLOW0");
  check_equal(get("IRQ_STATUS.GAP0", value) & get("IRQ_STATUS.GAP1", value), 1,
              "IRQ_STATUS.GAP0 and GAP1");

  // Reset in the middle of a pulse clears every counter
  pulse = make_pulse(0, next0, 256);
  pulse.stall_at = 80;
  pulse.stall_cycles = 2000;
  digitizer0.send(pulse);
  wait_cycles(300);
  reset_all(8);
  stats_configure(0, 8, 6, RING0 + 40'h1000_0000, STATUS0 + 40'h1000_0000, 64, 16);
  channel_enable(0, 1);
  stats_pulse(0, 7, 256, 10);
  stats_pulse(0, 8, 200);
  stats_pulse(0, 11, 256);
  stats_settle(0);
  stats_compare(0, "after reset mid-pulse");
endtask
