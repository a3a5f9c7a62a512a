// Reset tests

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

// Ingest geometry and limits of both channels, as test-top-ingest has them
int counters_log2_nr[2] = '{8, 9};
int counters_log2_slots[2] = '{6, 5};
int counters_gap_limit[2] = '{8, 64};
int counters_dup_window[2] = '{4, 16};

// Floor that the CS ingest model checks each header against
logic [31:0] counters_release[2];

// The RD scoreboard starts afresh here. The CS model is set up once at the
// start of the test and goes through the reset itself, so only its limits
// are written again.
task reset_ingest_setup();
  for (int channel = 0; channel < 2; channel++) begin
    if (Build == 0) begin
      ingest_fresh(channel);
      ingest_configure(channel, counters_log2_nr[channel], counters_log2_slots[channel],
                       channel == 0 ? RING0 : RING1, channel == 0 ? STATUS0 : STATUS1,
                       counters_gap_limit[channel], counters_dup_window[channel]);
    end else begin
      channel_setup(channel, counters_log2_nr[channel], counters_log2_slots[channel],
                    channel == 0 ? RING0 : RING1, channel == 0 ? STATUS0 : STATUS1,
                    counters_gap_limit[channel], counters_dup_window[channel]);
      tb_cs_ingest_limits(channel, counters_gap_limit[channel], counters_dup_window[channel]);
    end
  end
endtask

task counters_move_release(int channel, logic [31:0] point);
  if (Build == 0) begin
    ingest_release(channel, point);
  end else begin
    move_release(channel, point);
    counters_release[channel] = point;
  end
endtask

// A pulse to its port and to the ingest model of the build
task counters_stream(int channel, tb_pulse pulse);
  if (Build == 0) stream(channel, pulse);
  else cs_stream(channel, pulse, counters_release[channel], 0, 0);
endtask

task counters_range(int channel, logic [31:0] first, int count, int length, int stall_pct = 0);
  for (int i = 0; i < count; i++)
    counters_stream(channel, make_pulse(channel, first + i, length, stall_pct));
endtask

// First packet after an enable. The RD scoreboard discards it as the channel
// does, and the CS model never sees it.
task counters_discard(int channel, logic [31:0] count);
  if (Build == 0) stream(channel, make_pulse(channel, count, 16));
  else if (channel == 0) digitizer0.send(make_pulse(0, count, 16));
  else digitizer1.send(make_pulse(1, count, 16));
endtask

// Error response on the ring writes of one count: its whole slot in the RD
// ring, and in the CS ring the block beat of cell pair 3 in its group
task counters_write_error(int channel, logic [31:0] count);
  longint ring;
  longint low;
  int slot;
  ring = channel == 0 ? RING0 : RING1;
  slot = int'(count & ((32'd1 << counters_log2_slots[channel]) - 1));
  if (Build == 0) begin
    low = ring + longint'(slot) * (4 << counters_log2_nr[channel]);
    mem.add_error(low, low + (4 << counters_log2_nr[channel]) - 1, 0, 1);
    ingest_model[channel].error_slot[slot] = 1;
  end else begin
    low = ring + (3 * (longint'(1) << (counters_log2_slots[channel] - 2)) + slot / 4) * 32;
    cs_write_error_at(channel, low, low + 31);
  end
endtask

task counters_clear_errors();
  mem.clear_errors();
  for (int channel = 0; channel < 2; channel++) begin
    if (Build == 0) ingest_model[channel].error_slot.delete();
    else tb_cs_ingest_clear_errors(channel);
  end
endtask

task counters_compare(int channel, string what);
  if (Build == 0) ingest_compare(channel, what);
  else cs_ingest_check(channel, what);
endtask

function longint counters_model(int channel, string name);
  if (Build == 1) return tb_cs_ingest_stat(channel, name);
  case (name)
    "gap_events": return ingest_model[channel].gap_events;
    "resyncs": return ingest_model[channel].resyncs;
    "overflows": return ingest_model[channel].overflows;
    "write_errors": return ingest_model[channel].write_errors;
    default: return -1;
  endcase
endfunction

// rst_n low for exactly one cycle while GAP_EVENTS, RESYNCS, OVERFLOWS and
// WRITE_ERRORS of both channels are non-zero, with a pulse stalled on the
// channel 0 port and one streaming on channel 1. Every statistics value must
// read 0 afterwards, and both channels then take traffic again as the ingest
// model has it. On the CS build DUPLICATES, SHORT and LONG are non-zero as
// well, and each channel holds an open group at the reset.
task test_reset_counters();
  tb_pulse pulse;
  string events[$];
  logic [31:0] value;
  bit ok;
  bit hit;

  set_watchdog(2_000_000);
  memory_timing_default();
  reset_all(8);
  if (Build == 1)
    for (int channel = 0; channel < 2; channel++)
      void'(tb_cs_ingest_init(
          channel,
          counters_log2_nr[channel],
          counters_log2_slots[channel],
          channel == 0 ? RING0 : RING1,
          channel == 0 ? STATUS0 : STATUS1,
          counters_gap_limit[channel],
          counters_dup_window[channel]
      ));
  reset_ingest_setup();
  counters_move_release(0, 100);
  counters_move_release(1, 32'h0002_0000);
  channel_enable(0, 1);
  channel_enable(1, 1);
  counters_discard(0, 99);
  counters_discard(1, 32'h0001_FFFF);

  // Channel 0: a gap, a write error on the ring writes of 104, a
  // resynchronization to 130, then 170, which also lies past the 64 slots
  // above the floor. The CS build adds a short and a long pulse in the group
  // after 131, which the resynchronization to 170 writes early, a duplicate
  // of 170, and 171 to close the group of the dropped 170.
  counters_write_error(0, 104);
  counters_range(0, 100, 2, 256);
  counters_range(0, 104, 2, 256, 10);
  counters_range(0, 130, 2, 256);
  if (Build == 1) begin
    counters_stream(0, make_pulse(0, 132, 200));
    counters_stream(0, make_pulse(0, 133, 300));
  end
  counters_stream(0, make_pulse(0, 170, 256));
  if (Build == 1) counters_range(0, 170, 2, 256);

  // Channel 1: the same events with its own gap limit and 32 slots. In the
  // CS build the short 0x2_0007 closes the group with the write error, the
  // long 0x2_0008 is written early, and the dropped counts run on to
  // 0x2_0103, with a duplicate of 0x2_0101 on the way.
  counters_write_error(1, 32'h0002_0006);
  counters_range(1, 32'h0002_0000, 2, 512);
  counters_range(1, 32'h0002_0005, 2, 512, 10);
  if (Build == 1) begin
    counters_stream(1, make_pulse(1, 32'h0002_0007, 300));
    counters_stream(1, make_pulse(1, 32'h0002_0008, 700));
  end
  counters_range(1, 32'h0002_0100, 2, 512);
  if (Build == 1) counters_range(1, 32'h0002_0101, 3, 512);

  wait_ingest(0, Build == 0 ? 170 : 171, 200_000, ok);
  wait_ingest(1, Build == 0 ? 32'h0002_0101 : 32'h0002_0103, 200_000, ok);
  counters_clear_errors();
  events.push_back("gap_events");
  events.push_back("resyncs");
  events.push_back("overflows");
  events.push_back("write_errors");
  if (Build == 1) begin
    events.push_back("duplicates");
    events.push_back("short");
    events.push_back("long");
  end
  for (int channel = 0; channel < 2; channel++) begin
    string counts;
    counters_compare(channel, "before the one-cycle reset");
    counts = "";
    foreach (events[i]) begin
      check(counters_model(channel, events[i]) > 0, $sformatf(
            "ch%0d: the model counts %s before the reset", channel, events[i]));
      counts = {counts, $sformatf(" %s %0d", events[i], counters_model(channel, events[i]))};
    end
    $display("%s: ch%0d model before the reset:%s", test_name, channel, counts);
  end

  // The reset, with a burst of each channel on its way. On the CS build the
  // open groups hold 228 and 229 over the slots of 100 and 101, and 0x2_0104
  // over that of 0x2_0004. The reset discards them, so those slots keep
  // their bytes and status records.
  if (Build == 0) begin
    pulse = make_pulse(0, 171, 256);
    pulse.stall_at = 60;
    pulse.stall_cycles = 2000;
    digitizer0.send(pulse);
    digitizer1.send(make_pulse(1, 32'h0002_0102, 3000));
    wait_cycles(300);
  end else begin
    counters_move_release(0, 200);
    counters_move_release(1, 32'h0002_0100);
    counters_range(0, 228, 2, 256);
    pulse = make_pulse(0, 230, 256);
    pulse.stall_at = 60;
    pulse.stall_cycles = 2000;
    digitizer0.send(pulse);
    counters_stream(1, make_pulse(1, 32'h0002_0104, 512));
    digitizer1.send(make_pulse(1, 32'h0002_0105, 3000));
    wait_packet(1, 32'h0002_0105, 200, 20_000, hit);
    check(hit && digitizer0.stalling && tvalid[1], $sformatf(
          "channel 0 stalled in 230 and channel 1 streaming 0x2_0105 before the reset (%b %b %b)",
          hit,
          digitizer0.stalling,
          tvalid[1]
          ));
  end
  $display("%s: one-cycle reset at cycle %0d", test_name, cycle);
  reset_edges_watch(4);
  reset_all(1);
  first_cycle_access("one-cycle reset");
  wait_cycles(4);
  check_equal(reset_edges, 1, "clock edges with rst_n low");
  stats_cleared(0, "after the one-cycle reset");
  stats_cleared(1, "after the one-cycle reset");
  for (int channel = 0; channel < 2; channel++) begin
    reg_read(channel_reg(channel, "RELEASE"), value);
    check_equal(value, 0, $sformatf("ch%0d RELEASE after the one-cycle reset", channel));
    if (Build == 1) begin
      tb_cs_ingest_reset(channel);
      counters_release[channel] = 0;
      cs_ingest_check(channel, "rings after the one-cycle reset");
    end
  end

  // Traffic again, with a gap on each channel. The CS build needs counts 6
  // and 7 on channel 1 to close the group of 4 and 5.
  while (!digitizer0.idle() || !digitizer1.idle()) wait_cycles(16);
  reset_ingest_setup();
  channel_enable(0, 1);
  channel_enable(1, 1);
  counters_discard(0, 32'hDEAD_0000);
  counters_discard(1, 32'hDEAD_0000);
  counters_range(0, 0, 3, 256, 10);
  counters_range(0, 5, 3, 200);
  counters_range(1, 0, 2, 512, 10);
  counters_range(1, 4, Build == 0 ? 2 : 4, 600);
  wait_ingest(0, 7, 200_000, ok);
  wait_ingest(1, Build == 0 ? 5 : 7, 200_000, ok);
  counters_compare(0, "traffic after the one-cycle reset");
  counters_compare(1, "traffic after the one-cycle reset");
endtask
