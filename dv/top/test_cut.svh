// Cut pulses against ring geometry writes and short ENABLE toggles

// The ingest models are fed from the port logs: every beat a channel took and
// every APB write, each with its cycle. A CHn_CTRL write whose access phase is
// cycle a applies to the beats taken from cycle a + 2, so the replay puts it
// ahead of those beats and behind the earlier ones.
bit replay_enable[2];
bit replay_discard[2];
bit replay_open[2];
logic [31:0] replay_count[2];
int replay_samples[2];
int replay_beat_next[2];
int replay_write_next[2];
logic [31:0] replay_release[2];
tb_geometry_t replay_registers[2];
int replay_cuts[2];
int replay_cut_samples[2];

// Memory areas preset in both memories and compared after every phase
longint area_base[$];
longint area_bytes[$];

function void replay_begin();
  port_logging   = 1;
  mem.log_writes = 1;
  beat_log[0].delete();
  beat_log[1].delete();
  apb_write_log.delete();
  mem.write_log.delete();
  for (int channel = 0; channel < 2; channel++) begin
    replay_enable[channel] = 0;
    replay_discard[channel] = 1;
    replay_open[channel] = 0;
    replay_beat_next[channel] = 0;
    replay_write_next[channel] = 0;
    replay_release[channel] = 0;
    replay_registers[channel] = '{0, 0, 0, 0};
    replay_cuts[channel] = 0;
  end
  if (Build == 0) tb_ingest_forget();
  else tb_cs_ingest_forget();
endfunction

function void replay_finish(int channel);
  if (Build == 0) tb_ingest_taken(channel, replay_count[channel], replay_samples[channel]);
  else
    tb_cs_ingest_packet(channel, replay_count[channel], replay_samples[channel],
                        replay_release[channel], 0, 0);
  replay_open[channel] = 0;
endfunction

function void replay_beat(int channel, tb_beat_t beat);
  if (!replay_enable[channel]) return;
  if (replay_discard[channel]) begin
    if (beat.last) replay_discard[channel] = 0;
    return;
  end
  if (!replay_open[channel]) begin
    replay_open[channel] = 1;
    replay_count[channel] = beat.data;
    replay_samples[channel] = 0;
  end else begin
    if (Build == 0) tb_ingest_sample(channel, replay_samples[channel], beat.data);
    else tb_cs_ingest_sample(channel, replay_samples[channel], beat.data);
    replay_samples[channel]++;
  end
  if (beat.last) replay_finish(channel);
endfunction

// The fall cuts the open pulse. The rise discards through the next tlast and
// brings in the geometry that the registers hold
function void replay_write(int channel, tb_apb_write_t write);
  tb_geometry_t geometry;
  int address;
  address = int'(write.address);
  if (write.strobe != 4'hF)
    check(0, $sformatf("replay: write to 0x%03h with strobes %b", address, write.strobe));
  geometry = replay_registers[channel];
  if (address == reg_addr(channel_reg(channel, "CTRL"))) begin
    bit enable;
    enable = get("CHn_CTRL.ENABLE", write.data) != 0;
    if (replay_enable[channel] && !enable) begin
      if (replay_open[channel]) begin
        replay_cuts[channel]++;
        replay_cut_samples[channel] = replay_samples[channel];
        replay_finish(channel);
      end
      if (Build == 0) tb_ingest_unsync(channel);
      else tb_cs_ingest_disable(channel);
    end
    if (!replay_enable[channel] && enable) begin
      replay_discard[channel] = 1;
      if (Build == 0)
        tb_ingest_geometry(channel, geometry.log2_nr, geometry.log2_slots, geometry.ring_base,
                           geometry.status_base);
      else
        tb_cs_ingest_geometry(channel, geometry.log2_nr, geometry.log2_slots, geometry.ring_base,
                              geometry.status_base);
    end
    replay_enable[channel] = enable;
    return;
  end

  // Geometry registers take a write only while ENABLE is 0
  if (replay_enable[channel]) return;
  if (address == reg_addr(channel_reg(channel, "CFG"))) begin
    geometry.log2_nr = int'(get("CHn_CFG.LOG2_NR", write.data));
    geometry.log2_slots = int'(get("CHn_CFG.LOG2_SLOTS", write.data));
  end else if (address == reg_addr(channel_reg(channel, "RING_BASE_LO"))) begin
    geometry.ring_base[31:0] = write.data & 32'hFFFF_FFC0;
  end else if (address == reg_addr(channel_reg(channel, "RING_BASE_HI"))) begin
    geometry.ring_base[63:32] = write.data & 32'hFF;
  end else if (address == reg_addr(channel_reg(channel, "STATUS_BASE_LO"))) begin
    geometry.status_base[31:0] = write.data & 32'hFFFF_FFC0;
  end else if (address == reg_addr(channel_reg(channel, "STATUS_BASE_HI"))) begin
    geometry.status_base[63:32] = write.data & 32'hFF;
  end
  replay_registers[channel] = geometry;
endfunction

// Everything logged so far, except a write from the latest cycle, whose
// effect may still lie behind beats not yet taken
function void replay(int channel);
  longint limit;
  limit = monitor_cycle - 1;
  forever begin
    bit have_beat;
    bit have_write;
    have_beat = replay_beat_next[channel] < beat_log[channel].size();
    have_write = replay_write_next[channel] < apb_write_log.size() &&
        apb_write_log[replay_write_next[channel]].cycle <= limit;
    if (!have_beat && !have_write) break;
    if (have_write && (!have_beat || apb_write_log[replay_write_next[channel]].cycle + 2 <=
                           beat_log[channel][replay_beat_next[channel]].cycle)) begin
      replay_write(channel, apb_write_log[replay_write_next[channel]]);
      replay_write_next[channel]++;
    end else begin
      replay_beat(channel, beat_log[channel][replay_beat_next[channel]]);
      replay_beat_next[channel]++;
    end
  end
endfunction

// Floor moves between packets, so that the model checks each pulse against
// the floor the block used
task replay_move_release(int channel, logic [31:0] point);
  replay(channel);
  move_release(channel, point);
  replay_release[channel] = point;
  if (Build == 0) tb_ingest_release(channel, point);
endtask

function void area_add(longint base, longint bytes, logic [31:0] fill);
  area_base.push_back(base);
  area_bytes.push_back(bytes);
  if (Build == 0) tb_ingest_fill(base, bytes, fill);
  else tb_cs_ingest_fill(base, bytes, fill);
endfunction

// A ring and its status words, with room around both
function void area_geometry(tb_geometry_t geometry, logic [31:0] fill);
  area_add(geometry.ring_base - 4096,
           (longint'(4) << geometry.log2_nr << geometry.log2_slots) + 20480, fill);
  area_add(geometry.status_base - 256, (longint'(8) << geometry.log2_slots) + 4352, fill);
endfunction

// Only the registers that change, in register order
task geometry_change(int channel, tb_geometry_t from, tb_geometry_t to);
  if (from.log2_nr != to.log2_nr || from.log2_slots != to.log2_slots)
    reg_write(channel_reg(channel, "CFG"), put("CHn_CFG.LOG2_NR", to.log2_nr) | put(
              "CHn_CFG.LOG2_SLOTS", to.log2_slots));
  if (from.ring_base[31:0] != to.ring_base[31:0])
    reg_write(channel_reg(channel, "RING_BASE_LO"), to.ring_base[31:0]);
  if (from.ring_base[63:32] != to.ring_base[63:32])
    reg_write(channel_reg(channel, "RING_BASE_HI"), to.ring_base[63:32]);
  if (from.status_base[31:0] != to.status_base[31:0])
    reg_write(channel_reg(channel, "STATUS_BASE_LO"), to.status_base[31:0]);
  if (from.status_base[63:32] != to.status_base[63:32])
    reg_write(channel_reg(channel, "STATUS_BASE_HI"), to.status_base[63:32]);
endtask

task geometry_readback(int channel, tb_geometry_t geometry, string what);
  logic [31:0] word;
  logic [31:0] high;
  reg_read(channel_reg(channel, "CFG"), word);
  check_equal(word, put("CHn_CFG.LOG2_NR", geometry.log2_nr) | put(
              "CHn_CFG.LOG2_SLOTS", geometry.log2_slots), {what, ": CFG read back"});
  reg_read(channel_reg(channel, "RING_BASE_LO"), word);
  reg_read(channel_reg(channel, "RING_BASE_HI"), high);
  check_equal({high, word}, geometry.ring_base, {what, ": ring base read back"});
  reg_read(channel_reg(channel, "STATUS_BASE_LO"), word);
  reg_read(channel_reg(channel, "STATUS_BASE_HI"), high);
  check_equal({high, word}, geometry.status_base, {what, ": status base read back"});
  reg_read("IRQ_STATUS", word);
  check_equal(get("IRQ_STATUS.CFG_REJECT", word), 0, {what, ": CFG_REJECT"});
endtask

function bit digitizer_idle(int channel);
  return channel == 0 ? digitizer0.idle() : digitizer1.idle();
endfunction

task send(int channel, tb_pulse pulse);
  if (channel == 0) digitizer0.send(pulse);
  else digitizer1.send(pulse);
endtask

// Dummy packet that the channel discards after an enable
task send_discarded(int channel);
  send(channel, make_pulse(channel, 32'hDEAD_0000, 24));
endtask

function longint model_stat(int channel, string name);
  if (Build == 0) return tb_ingest_stat(channel, name);
  return tb_cs_ingest_stat(channel, name.tolower());
endfunction

// Waits at falling edges until the packet of `count` on a channel has taken
// at least `samples` samples. A write started at that edge has its access
// phase two cycles later.
task wait_packet(int channel, logic [31:0] count, int samples, int timeout, output bit hit);
  hit = 0;
  for (int i = 0; i < timeout; i++) begin
    @(negedge clk);
    if (in_packet[channel] && packet_word[channel] == count &&
        packet_beats[channel] - 1 >= samples) begin
      hit = 1;
      return;
    end
  end
endtask

// Preset areas and every W beat since the last call against the bytes the
// model wrote, then both forgotten
task memory_compare(string what, bit beats_required);
  longint bad;
  int stray;
  int beats;
  foreach (area_base[i]) begin
    bad = Build == 0 ? tb_ingest_compare_area(area_base[i], area_bytes[i]) :
        tb_cs_ingest_compare_area(area_base[i], area_bytes[i]);
    check(bad == 0, $sformatf(
          "%s: %0d words differ from the model in 0x%010h + 0x%0h",
          what,
          bad,
          area_base[i],
          area_bytes[i]
          ));
  end

  stray = 0;
  beats = mem.write_log.size();
  foreach (mem.write_log[i]) begin
    logic [31:0] written;
    tb_write_beat_t beat;
    beat = mem.write_log[i];
    written = Build == 0 ? tb_ingest_written(beat.address) : tb_cs_ingest_written(beat.address);
    if (written == 0 || (beat.strobe & ~written) != 0) begin
      stray++;
      if (stray <= 4)
        $display(
            "FAIL %s: W beat at 0x%010h (ID %0d, cycle %0d) strobes 0x%08h, model wrote 0x%08h",
            what,
            beat.address,
            beat.id,
            beat.cycle,
            beat.strobe,
            written
        );
    end
  end
  if (beats_required) check(beats != 0, $sformatf("%s: W beats seen", what));
  check(stray == 0, $sformatf(
        "%s: %0d of %0d W beats outside the bytes the model wrote", what, stray, beats));
  mem.write_log.delete();
  if (Build == 0) tb_ingest_forget();
  else tb_cs_ingest_forget();
endtask

// Wait until the digitizer is drained and the block has finished the model's
// last count, then compare counters, rings, preset areas and the W beats
// since the previous settle with the model
task settle_compare(int channel, string what);
  bit ok;
  while (!digitizer_idle(channel)) wait_cycles(16);
  wait_cycles(16);
  replay(channel);
  wait_ingest(channel, 32'(model_stat(channel, "LAST_COUNT")), 100_000, ok);
  replay(channel);
  if (Build == 0) stats_compare(channel, what);
  else cs_ingest_check(channel, what);

  // With +cut_debug the W beats are listed as runs of consecutive beats
  if ($test$plusargs("cut_debug")) begin
    longint run_start;
    longint run_cycle;
    int run_beats;
    run_beats = 0;
    foreach (mem.write_log[i]) begin
      if (run_beats != 0 && mem.write_log[i].address == run_start + 32 * run_beats) begin
        run_beats++;
      end else begin
        if (run_beats != 0)
          $display("  W run at 0x%010h, %0d beats from cycle %0d", run_start, run_beats, run_cycle);
        run_start = mem.write_log[i].address;
        run_cycle = mem.write_log[i].cycle;
        run_beats = 1;
      end
    end
    if (run_beats != 0)
      $display("  W run at 0x%010h, %0d beats from cycle %0d", run_start, run_beats, run_cycle);
  end
  memory_compare(what, 1);
endtask

task channel_start(int channel, tb_geometry_t geometry);
  channel_setup(channel, geometry.log2_nr, geometry.log2_slots, geometry.ring_base,
                geometry.status_base);
  if (Build == 0)
    tb_ingest_init(channel, geometry.log2_nr, geometry.log2_slots, geometry.ring_base,
                   geometry.status_base, 64, 16);
  else
    void'(tb_cs_ingest_init(
        channel,
        geometry.log2_nr,
        geometry.log2_slots,
        geometry.ring_base,
        geometry.status_base,
        64,
        16
    ));
endtask

// One cut and a geometry write. The channel is disabled after `leading` full
// pulses and then the pulse of count first + leading, which follows them
// after `pause` idle cycles and is cut after `kept` samples: while it
// streams, or while its input is stalled. Firmware then polls STATUS.IDLE
// (with `poll`), waits `delay` cycles and writes the changed registers.
task cut_round(string what, int channel, tb_geometry_t from, tb_geometry_t to, logic [31:0] first,
               int leading, int pause, int kept, bit stalled, bit poll, int delay,
               int stall_pct = 0);
  tb_pulse pulse;
  logic [31:0] cut_count;
  logic [31:0] status;
  string input_state;
  int polls;
  bit idle;
  bit hit;

  area_base.delete();
  area_bytes.delete();
  area_geometry(from, 32'hC0DE_0000 | 32'(first & 32'hFFF));
  area_geometry(to, 32'hC0DE_0000 | 32'(first & 32'hFFF));
  replay_move_release(channel, first);
  channel_enable(channel, 1);
  wait_cycles(8);
  send_discarded(channel);
  for (int i = 0; i < leading; i++)
    send(channel, make_pulse(channel, first + i, 1 << from.log2_nr, stall_pct));
  if (pause > 0) begin
    while (!digitizer_idle(channel)) @(negedge clk);
    repeat (pause) @(negedge clk);
  end
  cut_count = first + leading;
  pulse = make_pulse(channel, cut_count, 1 << from.log2_nr, stall_pct);

  // The cut
  if (stalled) begin
    pulse.stall_at = kept;
    pulse.stall_cycles = $urandom_range(1500, 200);
    send(channel, pulse);
    while (!(channel == 0 ? digitizer0.stalling : digitizer1.stalling)) @(negedge clk);
    repeat ($urandom_range(40)) @(negedge clk);
    hit = 1;
  end else begin
    send(channel, pulse);
    wait_packet(channel, cut_count, kept - 3, 200_000, hit);
  end
  check(hit, $sformatf("%s: packet %0d reached", what, cut_count));
  channel_enable(channel, 0);

  // Firmware waits for the memory port, then writes the new geometry
  polls = 0;
  idle  = !poll;
  while (!idle && polls < 10_000) begin
    reg_read("STATUS", status);
    idle = get("STATUS.IDLE", status) != 0;
    polls++;
  end
  wait_cycles(delay);
  geometry_change(channel, from, to);
  geometry_readback(channel, to, what);

  settle_compare(channel, {what, ", cut pulse"});
  input_state = stalled ? ", input stalled" : "";
  $display("%s: pulse %0d cut after %0d samples (%0d asked%s), %0d STATUS reads, %0d cycles", what,
           cut_count, replay_cut_samples[channel], kept, input_state, polls, delay);
  check_equal(replay_cuts[channel], 1, {what, ": cuts seen by the model"});
  replay_cuts[channel] = 0;
endtask

// The new geometry from the first pulse after the next enable: `after`
// pulses from `next`, then ENABLE falls
task cut_next(string what, int channel, tb_geometry_t to, logic [31:0] next, int after,
              int stall_pct = 0);
  replay_move_release(channel, next);
  channel_enable(channel, 1);
  wait_cycles(8);
  send_discarded(channel);
  for (int i = 0; i < after; i++)
    send(channel, make_pulse(channel, next + i, 1 << to.log2_nr, stall_pct));
  while (!digitizer_idle(channel)) wait_cycles(16);
  wait_cycles(16);
  channel_enable(channel, 0);
  settle_compare(channel, {what, ", pulses after the enable"});
  check_equal(replay_cuts[channel], 0, {what, ": no cut after the enable"});
endtask

function tb_geometry_t geometry_random(int log2_nr, longint region, bit keep_ring, bit keep_status,
                                       tb_geometry_t from);
  tb_geometry_t geometry;
  geometry.log2_nr = log2_nr;
  geometry.log2_slots = $urandom_range(4, 2);
  geometry.ring_base = keep_ring ? from.ring_base :
      region + longint'($urandom_range(255)) * 4096 + 64 * longint'($urandom_range(63));
  geometry.status_base = keep_status ? from.status_base :
      region + 40'h0100_0000 + longint'($urandom_range(255)) * 4096 +
      64 * longint'($urandom_range(63));
  return geometry;
endfunction

task test_cut_geometry();
  tb_geometry_t from;
  tb_geometry_t to;
  logic [31:0] count;
  int channel;
  int rounds;
  int log2_nr;
  int step[4] = '{-2, -1, 1, 2};

  set_watchdog(4_000_000);
  memory_timing_default();
  reset_all(8);
  replay_begin();
  channel = 0;

  // RD: N_r 1,024 and 4 slots, pulse 36 in slot 0 cut after 126 samples,
  // CH0_CFG to N_r 256 two cycles after STATUS.IDLE. CS: N_r 512 and 4 slots,
  // pulse 36 in lane 0 cut after 114 samples, new ring and status bases.
  // Pulse 36 comes after a pause, so that the first STATUS read shows IDLE.
  from = '{Build == 0 ? 10 : 9, 2, RING0, STATUS0};
  to = from;
  if (Build == 0) to.log2_nr = 8;
  else begin
    to.ring_base   = 40'hB5_FFFE_0000;
    to.status_base = 40'hFF_FC00_0000;
  end
  channel_start(channel, from);
  cut_round("fixed input", channel, from, to, 34, 2, 400, Build == 0 ? 126 : 114, 0, 1, 2);
  check_equal(replay_cut_samples[channel], Build == 0 ? 126 : 114,
              "fixed input: samples taken before the cut");

  // Cut pulse padded in its own slot of the old ring, status at the old base
  check_equal(unsigned'(tb_mem_read32(from.status_base)), 36, "fixed input: count word of slot 0");
  check_equal(unsigned'(tb_mem_read32(from.status_base + 4)), 2, "fixed input: flags of slot 0");
  if (Build == 0)
    check_equal(unsigned'(tb_mem_read32(from.ring_base + 4 * 1023)), 0,
                "fixed input: last cell of slot 0");
  else
    check_equal(unsigned'(tb_mem_read32(from.ring_base + 32 * 255 + 4)), 0,
                "fixed input: last cell of lane 0");
  cut_next("fixed input", channel, to, 40, 4);
  from   = to;

  // Random cut points, waits and geometries, each round from reset in a
  // memory region of its own
  rounds = 24;
  void'($value$plusargs("cut_rounds=%d", rounds));
  count = 100;
  for (int round = 0; round < rounds; round++) begin
    longint region;
    int leading;
    int kept;
    int stall_pct;
    bit stalled;
    int delays[8] = '{0, 1, 2, 3, 5, 12, 60, 250};
    logic [31:0] next;
    string what;
    region = 40'h50_0000_0000 + 40'h0400_0000 * round;

    // Old geometry of this round, from reset
    from   = geometry_random($urandom_range(10, 8), region, 0, 0, from);
    reset_all(8);
    replay_begin();
    channel_start(channel, from);

    // New geometry: N_r shorter or longer, other slots and bases
    log2_nr = from.log2_nr + step[round%4];
    if (log2_nr < 8) log2_nr = from.log2_nr + 1;
    if (log2_nr > 11) log2_nr = from.log2_nr - 1;
    if ($urandom_range(3) == 0) log2_nr = from.log2_nr;
    to = geometry_random(log2_nr, region + 40'h0200_0000, $urandom_range(2) == 0,
                         $urandom_range(2) == 0, from);
    if (to.log2_nr == from.log2_nr && to.log2_slots == from.log2_slots &&
        to.ring_base == from.ring_base)
      to.ring_base = region + 40'h0380_0000;

    leading = $urandom_range((1 << from.log2_slots) - 1);
    stalled = $urandom_range(2) == 0;
    kept = stalled ? $urandom_range((1 << from.log2_nr) - 1) :
        $urandom_range((1 << from.log2_nr) - 1, 3);
    next = count + leading + 1 + $urandom_range(20);
    stall_pct = $urandom_range(1) * 5;
    what = $sformatf(
        "round %0d: N_r %0d, %0d slots, ring 0x%010h, status 0x%010h to N_r %0d, %0d slots, ring 0x%010h, status 0x%010h",
        round,
        1 << from.log2_nr,
        1 << from.log2_slots,
        from.ring_base,
        from.status_base,
        1 << to.log2_nr,
        1 << to.log2_slots,
        to.ring_base,
        to.status_base
    );
    cut_round(what, channel, from, to, count, leading, $urandom_range(1) * 300, kept, stalled,
              $urandom_range(3) != 0, delays[$urandom_range(7)], stall_pct);
    cut_next(what, channel, to, next, $urandom_range(1 << to.log2_slots, 1), stall_pct);
    from = to;
    count += 64;
  end
endtask

// ENABLE written 0 and, `gap` cycles after that access, 1 while the
// channel holds pulse `first + 1` of `long_length` samples after a short
// pulse of `short_length`. The write goes out once the long pulse has taken
// `samples` samples and, with `stalled`, tready is low (if it goes low
// within 40 cycles). The pulse `jump` counts further on and the one after
// it follow in the same stream.
task toggle_round(string what, int channel, int log2_nr, logic [31:0] first, int short_length,
                  int long_length, int samples, bit stalled, int gap, int jump, int stall_pct = 0);
  longint fall_cycle;
  longint rise_cycle;
  longint quiet_first;
  longint quiet_last;
  int control;
  int waited;
  bit hit;

  replay_move_release(channel, first);
  channel_enable(channel, 1);
  wait_cycles(8);
  send_discarded(channel);
  wait_cycles(40);
  send(channel, make_pulse(channel, first, short_length));
  send(channel, make_pulse(channel, first + 1, long_length, stall_pct));
  send(channel, make_pulse(channel, first + 1 + jump, 1 << log2_nr));
  send(channel, make_pulse(channel, first + 2 + jump, 1 << log2_nr));

  wait_packet(channel, first + 1, samples, 20_000, hit);
  check(hit, $sformatf("%s: packet %0d reached", what, first + 1));
  waited = 0;
  while (stalled && tready[channel] && in_packet[channel] && waited < 40) begin
    @(negedge clk);
    waited++;
  end
  channel_enable(channel, 0);
  if (gap > 0) wait_cycles(gap);
  channel_enable(channel, 1);

  // The span without a beat taken around the fall, for the log
  while (!digitizer_idle(channel)) wait_cycles(16);
  control = reg_addr(channel_reg(channel, "CTRL"));
  fall_cycle = 0;
  rise_cycle = 0;
  for (int i = apb_write_log.size() - 1; i > 0; i--) begin
    if (apb_write_log[i].address == 16'(control) && apb_write_log[i-1].address == 16'(control)) begin
      rise_cycle = apb_write_log[i].cycle + 2;
      fall_cycle = apb_write_log[i-1].cycle + 2;
      break;
    end
  end
  quiet_first = 0;
  quiet_last  = 0;
  for (int i = 1; i < beat_log[channel].size(); i++) begin
    if (beat_log[channel][i-1].cycle < fall_cycle && beat_log[channel][i].cycle >= fall_cycle) begin
      quiet_first = beat_log[channel][i-1].cycle + 1;
      quiet_last  = beat_log[channel][i].cycle - 1;
    end
  end
  $display("%s: ENABLE 0 from cycle %0d, 1 from %0d; no beat taken in cycles %0d to %0d", what,
           fall_cycle, rise_cycle, quiet_first, quiet_last);

  wait_cycles(16);
  channel_enable(channel, 0);
  settle_compare(channel, what);
endtask

// The same toggle while the channel's input is held by the memory: AW is
// refused until the channel has kept tready low for `low` cycles inside a
// packet of a stream of full pulses, ENABLE is written 0 and, `gap` cycles
// after that access, 1, and AW is refused for `hold` more cycles
task toggle_held_round(string what, int channel, int log2_nr, logic [31:0] first, int low, int gap,
                       int hold);
  int saved_stall_pct;
  int low_cycles;
  longint waited;

  replay_move_release(channel, first);
  channel_enable(channel, 1);
  wait_cycles(8);
  send_discarded(channel);
  wait_cycles(40);
  saved_stall_pct  = mem.aw_stall_pct;
  mem.aw_stall_pct = 100;
  for (int i = 0; i < 40; i++)
    send(channel, make_pulse(channel, first + i, i % 5 == 3 ? 1 << (log2_nr - 1) : 1 << log2_nr));

  low_cycles = 0;
  waited = 0;
  while (low_cycles < low && waited < 100_000) begin
    @(negedge clk);
    waited++;
    low_cycles = in_packet[channel] && !tready[channel] ? low_cycles + 1 : 0;
  end
  check(low_cycles == low, $sformatf("%s: tready low for %0d cycles inside a packet", what, low));
  channel_enable(channel, 0);
  if (gap > 0) wait_cycles(gap);
  channel_enable(channel, 1);
  wait_cycles(hold);
  mem.aw_stall_pct = saved_stall_pct;
  $display("%s: packet 0x%08h held after %0d beats, %0d cycles with tready low before the toggle",
           what, packet_word[channel], packet_beats[channel], low);

  while (!digitizer_idle(channel)) wait_cycles(16);
  wait_cycles(16);
  channel_enable(channel, 0);
  settle_compare(channel, what);
  check_equal(replay_cuts[channel], 1, {what, ": cuts seen by the model"});
  replay_cuts[channel] = 0;
endtask

// Byte address of a raw sample in the layout of the build
function longint cell_address(tb_geometry_t geometry, int slot, int index);
  if (Build == 0) return geometry.ring_base + ((longint'(slot) << geometry.log2_nr) + index) * 4;
  return geometry.ring_base + (longint'(index >> 1) << geometry.log2_slots) * 8 + slot * 8 +
      (index & 1) * 4;
endfunction

task test_enable_toggle();
  tb_geometry_t geometry;
  int channel;
  int rounds;
  logic [31:0] count;
  logic [31:0] value;

  set_watchdog(4_000_000);
  memory_timing_default();
  reset_all(8);
  replay_begin();
  channel  = 1;
  geometry = '{8, 6, RING1, STATUS1};
  channel_start(channel, geometry);
  area_add(RING1 - 4096, (longint'(4) << 10 << 6) + 20480, 32'hC0DE_0F00);
  area_add(STATUS1 - 256, (longint'(8) << 6) + 4352, 32'hC0DE_0F00);

  // Pulse 10 of 4 samples, pulse 11 cut after 3 samples while tready is low,
  // the rest of its packet discarded, pulse 20 taken as is. The CS channel
  // keeps taking beats while it pads, so pulse 11 is cut later there.
  toggle_round("fixed input", channel, 8, 10, 4, 303, 3, 1, 0, 9);
  if (Build == 0)
    check_equal(replay_cut_samples[channel], 3, "fixed input: samples of pulse 11 before the cut");
  check_equal(model_stat(channel, "SHORT"), 2, "fixed input: model SHORT");
  check_equal(model_stat(channel, "GAP_EVENTS"), 0, "fixed input: model GAP_EVENTS");
  check_equal(model_stat(channel, "RESYNCS"), 0, "fixed input: model RESYNCS");
  check_equal(unsigned'(tb_mem_read32(STATUS1 + 8 * 11)), 11, "fixed input: count word of slot 11");
  check_equal(unsigned'(tb_mem_read32(STATUS1 + 8 * 11 + 4)), 2, "fixed input: flags of slot 11");
  check_equal(unsigned'(tb_mem_read32(STATUS1 + 8 * 20)), 20, "fixed input: count word of slot 20");
  check_equal(unsigned'(tb_mem_read32(STATUS1 + 8 * 20 + 4)), 0, "fixed input: flags of slot 20");
  check_equal(unsigned'(tb_mem_read32(cell_address(geometry, 11, replay_cut_samples[channel]))), 0,
              "fixed input: first padded cell of slot 11");
  reg_read(channel_reg(channel, "SHORT"), value);
  check_equal(value, 2, "fixed input: SHORT");

  // Random short pulses (so random padding stalls), toggle points and gaps,
  // each round from reset
  rounds = 24;
  void'($value$plusargs("toggle_rounds=%d", rounds));
  count = 100;
  for (int round = 0; round < rounds; round++) begin
    int gaps[6] = '{0, 0, 1, 2, 6, 40};
    int short_length;
    int long_length;
    int samples;
    int gap;
    int jump;
    int stall_pct;
    bit stalled;
    string tready_note;
    string what;
    geometry.log2_nr = $urandom_range(10, 8);
    short_length = $urandom_range((1 << geometry.log2_nr) - 1);
    long_length = $urandom_range(400, 10);
    samples = $urandom_range(4);
    stalled = $urandom_range(3) != 0;
    gap = gaps[$urandom_range(5)];
    jump = $urandom_range(40, 1);
    stall_pct = $urandom_range(2) == 0 ? 10 : 0;
    tready_note = stalled ? " and tready low" : "";
    what = $sformatf(
        "round %0d: N_r %0d, pulses of %0d and %0d samples, toggle after %0d%s, gap %0d, jump %0d, stalls %0d %%",
        round,
        1 << geometry.log2_nr,
        short_length,
        long_length,
        samples,
        tready_note,
        gap,
        jump,
        stall_pct
    );
    reset_all(8);
    replay_begin();
    channel_start(channel, geometry);
    toggle_round(what, channel, geometry.log2_nr, count, short_length, long_length, samples,
                 stalled, gap, jump, stall_pct);
    count += 64;
  end

  // Input held by refused AW, toggles after random spells of tready low
  rounds = 12;
  void'($value$plusargs("held_rounds=%d", rounds));
  for (int round = 0; round < rounds; round++) begin
    int gaps[4] = '{0, 1, 3, 30};
    int low;
    int gap;
    int hold;
    string what;
    geometry.log2_nr = $urandom_range(9, 8);
    low = $urandom_range(40, 1);
    gap = gaps[$urandom_range(3)];
    hold = $urandom_range(600);
    what = $sformatf(
        "held round %0d: N_r %0d, toggle after %0d cycles of tready low, gap %0d, AW refused %0d cycles more",
        round,
        1 << geometry.log2_nr,
        low,
        gap,
        hold
    );
    reset_all(8);
    replay_begin();
    channel_start(channel, geometry);
    toggle_held_round(what, channel, geometry.log2_nr, count, low, gap, hold);
    count += 64;
  end
endtask
