// Random cuts, ENABLE toggles and ring geometry writes on both channels

int random_log2_n;
tb_geometry_t random_geometry[2];
logic [31:0] random_count[2];
int random_tally[string];

function void tally(string name);
  if (random_tally.exists(name)) random_tally[name]++;
  else random_tally[name] = 1;
endfunction

// Four regions per channel, with different high address words
function longint random_region(int channel);
  return 40'h50_0000_0000 + longint'(channel) * 40'h10_0000_0000 +
      longint'($urandom_range(3)) * 40'h1_0400_0000;
endfunction

// Mostly short rings, sometimes up to the build's LOG2_N
function int random_log2_nr();
  int roll;
  roll = $urandom_range(99);
  if (roll < 40) return 8;
  if (roll < 60) return 9;
  if (roll < 78 || random_log2_n < 11) return 10;
  if (roll < 90 || random_log2_n < 12) return 11;
  return random_log2_n > 12 ? $urandom_range(random_log2_n, 12) : random_log2_n;
endfunction

// Rings stay within 1 MB
function tb_geometry_t random_geometry_pick(int channel, tb_geometry_t from, bit whole);
  tb_geometry_t to;
  int slots_max;
  to = from;
  if (whole || $urandom_range(99) < 60) to.log2_nr = random_log2_nr();
  slots_max = 18 - to.log2_nr > 6 ? 6 : 18 - to.log2_nr;
  if (whole || $urandom_range(1) == 0 || to.log2_slots > slots_max)
    to.log2_slots = $urandom_range(slots_max, 2);
  if (whole || $urandom_range(1) == 0)
    to.ring_base = random_region(channel) + longint'($urandom_range(255)) * 4096 +
        64 * longint'($urandom_range(63));
  if (whole || $urandom_range(2) == 0)
    to.status_base = random_region(channel) + 40'h0100_0000 +
        longint'($urandom_range(255)) * 4096 + 64 * longint'($urandom_range(63));
  if (!whole && to == from) to.ring_base = to.ring_base ^ 40'h0_0010_0000;
  return to;
endfunction

// Mostly the next count, sometimes a short gap or a repeat
function logic [31:0] random_step();
  int roll;
  roll = $urandom_range(99);
  if (roll < 8) return 32'($urandom_range(4, 2));
  if (roll < 11) return 0;
  return 1;
endfunction

// Around N_r: short, exact or long
function int random_length(int log2_nr);
  int cells;
  int roll;
  cells = 1 << log2_nr;
  roll  = $urandom_range(99);
  if (roll < 30) return cells;
  if (roll < 45) return $urandom_range(cells - 1);
  if (roll < 60) return cells - $urandom_range(4, 1);
  if (roll < 80) return cells + $urandom_range(4, 1);
  if (roll < 92) return cells + $urandom_range(cells / 2, 5);
  return $urandom_range(3);
endfunction

// Samples taken before the cut: the header alone, around N_r, before the
// tlast beat, or anywhere
function int random_cut_point(int length, int cells);
  int points[$];
  points = '{0, 1, cells - 1, cells, cells + 1, length - 1, length - 2};
  if ($urandom_range(2) == 0) return $urandom_range(length - 1);
  forever begin
    int point;
    point = points[$urandom_range(points.size() - 1)];
    if (point >= 0 && point < length) return point;
  end
endfunction

function void random_memory_timing();
  int latency[3][2] = '{'{100, 250}, '{2, 20}, '{20, 400}};
  int pick;
  pick = $urandom_range(2);
  mem.latency_min = latency[pick][0];
  mem.latency_max = latency[pick][1];
  mem.aw_stall_pct = $urandom_range(3) == 0 ? $urandom_range(60) : $urandom_range(10);
  mem.w_stall_pct = $urandom_range(3) == 0 ? $urandom_range(60) : $urandom_range(10);
  mem.ar_stall_pct = $urandom_range(10);
  mem.b_gap_pct = $urandom_range(3) == 0 ? $urandom_range(60) : $urandom_range(10);
  mem.r_gap_pct = $urandom_range(10);
endfunction

// Memory held: 1 AW refused, 2 W refused, 3 B withheld
int held_saved;

function void hold_start(int kind);
  case (kind)
    1: begin
      held_saved = mem.aw_stall_pct;
      mem.aw_stall_pct = 100;
    end
    2: begin
      held_saved = mem.w_stall_pct;
      mem.w_stall_pct = 100;
    end
    3: begin
      held_saved = mem.b_gap_pct;
      mem.b_gap_pct = 100;
    end
    default: ;
  endcase
endfunction

function void hold_end(int kind);
  case (kind)
    1: mem.aw_stall_pct = held_saved;
    2: mem.w_stall_pct = held_saved;
    3: mem.b_gap_pct = held_saved;
    default: ;
  endcase
endfunction

function bit channel_stalling(int channel);
  return channel == 0 ? digitizer0.stalling : digitizer1.stalling;
endfunction

// With +cut_trace the packets a channel took in the trial are listed as
// header word, beats and the cycles of their first and last beat, with the
// CHn_CTRL and geometry writes between them
task random_trace(int channel, int beat_first, int write_first);
  int write;
  int beat;
  write = write_first;
  beat  = beat_first;
  while (beat < beat_log[channel].size() || write < apb_write_log.size()) begin
    if (write < apb_write_log.size() && (beat >= beat_log[channel].size() ||
                                         apb_write_log[write].cycle < beat_log[channel][beat].cycle)) begin
      $display("  cycle %0d: write 0x%08h to 0x%03h", apb_write_log[write].cycle,
               apb_write_log[write].data, apb_write_log[write].address);
      write++;
    end else begin
      int last;
      last = beat;
      while (last + 1 < beat_log[channel].size() && !beat_log[channel][last].last &&
             (write >= apb_write_log.size() ||
              beat_log[channel][last+1].cycle < apb_write_log[write].cycle))
        last++;
      $display("  cycles %0d to %0d: %0d beats from 0x%08h%s", beat_log[channel][beat].cycle,
               beat_log[channel][last].cycle, last - beat + 1, beat_log[channel][beat].data,
               beat_log[channel][last].last ? ", tlast" : "");
      beat = last + 1;
    end
  end
endtask

// Both channels drained and replayed, then counters, rings, preset areas and
// every W beat against the model
task random_settle(string what);
  bit ok;
  for (int channel = 0; channel < 2; channel++)
    while (!digitizer_idle(channel)) wait_cycles(16);
  wait_cycles(16);
  for (int channel = 0; channel < 2; channel++) begin
    replay(channel);
    if (model_stat(channel, "LAST_VALID") != 0)
      wait_ingest(channel, 32'(model_stat(channel, "LAST_COUNT")), 400_000, ok);
  end
  for (int channel = 0; channel < 2; channel++) begin
    replay(channel);
    if (Build == 0) stats_compare(channel, what);
    else cs_ingest_check(channel, what);
  end

  memory_compare(what, 0);
endtask

// A geometry write while ENABLE is 1 is ignored and raises CFG_REJECT
task rejected_write(int channel, tb_geometry_t geometry, string what);
  logic [31:0] word;
  int other_nr;
  other_nr = geometry.log2_nr == 8 ? 9 : geometry.log2_nr - 1;
  if ($urandom_range(1) == 0)
    reg_write(channel_reg(channel, "CFG"), put("CHn_CFG.LOG2_NR", other_nr) | put(
              "CHn_CFG.LOG2_SLOTS", geometry.log2_slots));
  else reg_write(channel_reg(channel, "RING_BASE_LO"), geometry.ring_base[31:0] ^ 32'h0004_0000);
  reg_read("IRQ_STATUS", word);
  check_equal(get("IRQ_STATUS.CFG_REJECT", word), 1, {what, ": CFG_REJECT after a write while enabled"});
  clear_irq("CFG_REJECT");
  reg_read(channel_reg(channel, "CFG"), word);
  check_equal(word, put("CHn_CFG.LOG2_NR", geometry.log2_nr) | put(
              "CHn_CFG.LOG2_SLOTS", geometry.log2_slots), {what, ": CFG after the ignored write"});
  reg_read(channel_reg(channel, "RING_BASE_LO"), word);
  check_equal(word, geometry.ring_base[31:0], {what, ": RING_BASE_LO after the ignored write"});
endtask

// One trial on `channel`: enable, pulses, a cut, ENABLE low for a while with
// a possible geometry write, enable, pulses, disable, compare. The other
// channel may stream pulses of its own meanwhile.
task cut_trial(int trial, int channel);
  int offs[9] = '{1, 1, 2, 4, 10, 30, 100, 250, 400};
  int delays[8] = '{0, 0, 1, 2, 3, 12, 60, 250};
  string hold_names[4] = '{"none", "AW", "W", "B"};
  tb_geometry_t from;
  tb_geometry_t to;
  tb_pulse pulse;
  logic [31:0] first;
  logic [31:0] cut_count;
  logic [31:0] next;
  logic [31:0] status;
  longint fall_cycle;
  longint waited;
  int other;
  int stall_pct;
  int leading;
  int tail;
  int after;
  int length;
  int kept;
  int off;
  int delay;
  int hold;
  int hold_release;
  int polls;
  int cuts_before;
  bit change;
  bit poll;
  bit stalled;
  bit overflow;
  bit background;
  bit reject;
  bit hold_early;
  bit idle;
  bit hit;
  string what;
  string cut_note;
  string change_note;
  int trace_beat;
  int trace_write;

  other = 1 - channel;
  trace_beat = beat_log[channel].size();
  trace_write = apb_write_log.size();
  from = random_geometry[channel];
  change = $urandom_range(1);
  to = change ? random_geometry_pick(channel, from, 0) : from;
  background = $urandom_range(1);
  overflow = $urandom_range(7) == 0;
  stall_pct = $urandom_range(2) == 0 ? $urandom_range(30) : 0;
  random_memory_timing();

  // Preset rings and status areas, while both channels are quiet
  area_base.delete();
  area_bytes.delete();
  area_geometry(from, 32'hC0DE_0000 | 32'(trial & 16'hFFFF));
  if (change) area_geometry(to, 32'hC0DE_0000 | 32'(trial & 16'hFFFF));
  area_geometry(random_geometry[other], 32'hC0DE_0000 | 32'(trial & 16'hFFFF));

  // Normally the floor lies far ahead, so every count is behind it and
  // written. In an overflow trial the counts start at the floor.
  first = random_count[channel];
  replay_move_release(channel, overflow ? first : first + 4096);

  if (background) begin
    logic [31:0] count;
    count = random_count[other];
    replay_move_release(other, count + 4096);
    channel_enable(other, 1);
    wait_cycles(8);
    send_discarded(other);
    for (int i = $urandom_range(6, 1); i > 0; i--) begin
      send(other, make_pulse(other, count, random_length(random_geometry[other].log2_nr),
                             stall_pct));
      count += random_step();
    end
    random_count[other] = count + 128;
  end

  // Pulses up to the cut
  channel_enable(channel, 1);
  wait_cycles($urandom_range(8, 4));
  send_discarded(channel);
  leading = overflow ? $urandom_range((1 << from.log2_slots) + 2) : $urandom_range(4);
  cut_count = first;
  for (int i = 0; i < leading; i++) begin
    send(channel, make_pulse(channel, cut_count, random_length(from.log2_nr), stall_pct));
    cut_count += random_step();
  end
  length = random_length(from.log2_nr);
  if (length == 0) length = 1;
  kept = random_cut_point(length, 1 << from.log2_nr);
  stalled = $urandom_range(1);
  pulse = make_pulse(channel, cut_count, length, stall_pct);
  if (stalled) begin
    pulse.stall_at = kept;
    pulse.stall_cycles = $urandom_range(3) == 0 ? $urandom_range(60, 32) : $urandom_range(1500, 100);
  end
  send(channel, pulse);
  tail = $urandom_range(2);
  for (int i = 0; i < tail; i++)
    send(channel, make_pulse(channel, cut_count + 1 + i, random_length(from.log2_nr), stall_pct));

  // The cut, with the memory held from just before or just after it
  hold = $urandom_range(2) == 0 ? 0 : $urandom_range(3, 1);
  if (stalled) begin
    waited = 0;
    while (!channel_stalling(channel) && waited < 400_000) begin
      @(negedge clk);
      waited++;
    end
    hit = channel_stalling(channel);
    repeat ($urandom_range(20)) @(negedge clk);
  end else begin
    int aim;
    aim = kept - $urandom_range(6);
    if (aim < 0) aim = 0;
    wait_packet(channel, cut_count, aim, 400_000, hit);
  end
  check(hit, $sformatf("trial %0d: packet %0d reached", trial, cut_count));
  cuts_before = replay_cuts[channel];
  hold_early = $urandom_range(1);
  if (hold_early) hold_start(hold);
  channel_enable(channel, 0);
  fall_cycle = cycle;
  if (!hold_early) hold_start(hold);

  // ENABLE low, the hold released before, during or after the geometry write
  poll = $urandom_range(2) != 0;
  delay = delays[$urandom_range(7)];
  off = offs[$urandom_range(8)];
  hold_release = change && poll ? 0 : $urandom_range(2);
  if (hold_release == 0) begin
    wait_cycles($urandom_range(3) == 0 ? 0 : $urandom_range(600));
    hold_end(hold);
  end
  polls = 0;
  if (change) begin
    idle = !poll;
    while (!idle && polls < 2000) begin
      reg_read("STATUS", status);
      idle = get("STATUS.IDLE", status) != 0;
      polls++;
    end
    if (poll && !idle) tally("IDLE not seen in 2,000 reads");
    wait_cycles(delay);
    geometry_change(channel, from, to);
  end
  if (hold_release == 1) hold_end(hold);
  while (cycle - fall_cycle < off) @(posedge clk);
  channel_enable(channel, 1);
  off = int'(cycle - fall_cycle);
  if (hold_release == 2) begin
    wait_cycles($urandom_range(600));
    hold_end(hold);
  end

  // Pulses after the enable, some of them behind the count before the cut
  wait_cycles($urandom_range(8, 4));
  send_discarded(channel);
  next = cut_count + 1 + tail + $urandom_range(20) - ($urandom_range(3) == 0 ? 8 : 0);
  after = overflow ? $urandom_range((1 << to.log2_slots) + 2) : $urandom_range(5, 1);
  for (int i = 0; i < after; i++) begin
    send(channel, make_pulse(channel, next, random_length(to.log2_nr), stall_pct));
    next += random_step();
  end
  // The closing count lies beyond every other count of the channel so far,
  // so that LAST_COUNT shows it only once the trial is finished
  send(channel, make_pulse(channel, first + 2048, random_length(to.log2_nr), stall_pct));
  reject = $urandom_range(4) == 0;
  if (reject) rejected_write(channel, to, $sformatf("trial %0d", trial));
  while (!digitizer_idle(channel) || !digitizer_idle(other)) wait_cycles(16);
  wait_cycles(16);
  channel_enable(channel, 0);
  if (background) channel_enable(other, 0);
  random_geometry[channel] = to;
  random_count[channel] = first + 2048 + 128;
  replay(channel);

  cut_note = replay_cuts[channel] == cuts_before ? "not cut" :
      $sformatf("cut after %0d samples", replay_cut_samples[channel]);
  if (stalled) cut_note = {cut_note, " with the input stalled"};
  change_note = "";
  if (change)
    change_note = $sformatf(
        " to N_r %0d, %0d slots, ring 0x%010h, status 0x%010h (%s, %0d cycles)",
        1 << to.log2_nr,
        1 << to.log2_slots,
        to.ring_base,
        to.status_base,
        poll ? "after IDLE" : "no poll",
        delay
    );
  $display(
      "trial %0d ch%0d: N_r %0d, %0d slots, ring 0x%010h, status 0x%010h%s, pulse 0x%08h of %0d samples %s (asked %0d), memory held %s, ENABLE low %0d cycles",
      trial, channel, 1 << from.log2_nr, 1 << from.log2_slots, from.ring_base, from.status_base,
      change_note, cut_count, length, cut_note, kept, hold_names[hold], off);
  what = $sformatf("trial %0d", trial);
  if ($test$plusargs("cut_trace")) random_trace(channel, trace_beat, trace_write);
  random_settle(what);
  geometry_readback(channel, to, what);

  // A stalled pulse is open at the fall with exactly `kept` samples
  if (stalled) begin
    check_equal(replay_cuts[channel] - cuts_before, 1, {what, ": cuts seen by the model"});
    check_equal(replay_cut_samples[channel], kept, {what, ": samples before the cut"});
  end
  check(replay_cuts[channel] - cuts_before <= 1, {what, ": at most one cut"});

  tally(change ? (poll ? "geometry after IDLE" : "geometry without poll") : "no geometry change");
  tally(stalled ? "cut input stalled" : "cut streaming");
  if (replay_cuts[channel] != cuts_before) begin
    if (replay_cut_samples[channel] == 0) tally("cut after the header");
    else if (replay_cut_samples[channel] == length - 1) tally("cut before the tlast beat");
    if (replay_cut_samples[channel] == (1 << from.log2_nr)) tally("cut at exactly N_r");
    if (replay_cut_samples[channel] < (1 << from.log2_nr)) tally("cut short");
    if (replay_cut_samples[channel] > (1 << from.log2_nr)) tally("cut long");
  end else tally("no cut");
  if (hold != 0) tally({"memory held ", hold_names[hold]});
  if (off <= 4) tally("ENABLE low 4 cycles or less");
  if (overflow) tally("overflow");
  if (background) tally("other channel streaming");
  if (reject) tally("rejected write");
endtask

task test_cut_random();
  logic [31:0] word;
  int trials;

  trials = 40;
  void'($value$plusargs("cut_trials=%d", trials));
  set_watchdog(longint'(trials) * 2_000_000 + 1_000_000);
  memory_timing_default();
  reset_all(8);
  replay_begin();
  reg_read("BUILD", word);
  random_log2_n = int'(get("BUILD.LOG2_N", word));
  check(random_log2_n >= 8 && random_log2_n <= 14, $sformatf("BUILD.LOG2_N %0d", random_log2_n));
  for (int channel = 0; channel < 2; channel++) begin
    random_geometry[channel] = random_geometry_pick(channel, '{0, 0, 0, 0}, 1);
    random_count[channel] = $urandom;
    channel_start(channel, random_geometry[channel]);
  end

  for (int trial = 0; trial < trials; trial++) cut_trial(trial, $urandom_range(1));

  foreach (random_tally[name]) $display("cut_random: %0d trials with %s", random_tally[name], name);
endtask
