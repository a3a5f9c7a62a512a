// Both digitizers collecting while a timed job runs

// Traffic beside the job
localparam int CollectOff = 0;
localparam int CollectPaced = 1;
localparam int CollectFull = 2;

// Collection at 4,000 Hz on a 333 MHz clock, one 8,192-sample pulse per period
localparam int CollectPeriodCycles = 83_333;
localparam int CollectPeriodSamples = 8_192;

// Channel 1 collects on its own ring, which holds every pulse of a run
localparam int CollectLog2Nr1 = 13;
localparam int CollectLog2Slots1 = 9;
localparam logic [31:0] CollectFirstCount1 = 32'h0001_0000;

int collect_mode;
bit collect_stop;
int collect_length[2];
int collect_period[2];
int collect_sent[2];
bit collect_cut[2];
logic [31:0] collect_next[2];
logic [31:0] collect_end_count[2];
logic [31:0] collect_release[2];
longint collect_beats[2];

// The test's traffic, or the one a +collect plusarg names
function void collect_select(int mode);
  string traffic;
  collect_mode = mode;
  void'($value$plusargs("collect=%d", collect_mode));
  if (collect_mode == CollectOff) traffic = "idle";
  else if (collect_mode == CollectPaced) traffic = "collecting at 4,000 Hz";
  else traffic = "streaming without pause";
  $display("%s: digitizers %s while the job runs", test_name, traffic);
endfunction

// Channel 0 segment preloaded behind empty packets, with the ingest model of
// the build seeing the same packets and the same preload
task collect_segment(int log2_size, int log2_slots, logic [31:0] p0);
  logic [31:0] last;
  int pulses;
  bit ok;

  pulses = 1 << log2_size;
  last   = p0 + pulses - 1;
  if (Build == 1) last = last | 3;
  collect_release[0] = p0;
  channel_setup(0, log2_size, log2_slots, RING0, STATUS0);
  if (Build == 1) begin
    void'(tb_cs_ingest_init(0, log2_size, log2_slots, RING0, STATUS0, 64, 16));
  end else begin
    tb_ingest_init(0, log2_size, log2_slots, RING0, STATUS0, 64, 16);
    tb_ingest_release(0, p0);
  end
  move_release(0, p0);
  channel_enable(0, 1);
  digitizer0.send(make_pulse(0, p0 - 2, 4));

  for (logic [31:0] count = p0; count != last + 1; count++) collect_send(0, count, 0);
  wait_ingest(0, last, longint'(pulses) * (4 * pulses + 64) + 100_000, ok);
  check(ok, "segment ingested");
  tb_chain_preload();
  tb_chain_preload_ingest();
  collect_next[0] = last + 1;
endtask

// One pulse to its port and to the ingest model. The segment's last group is
// written out before the job is submitted, so no later group holds the last
// pulse of a pending job and the CS model is given none.
task collect_send(int channel, logic [31:0] count, int length);
  tb_pulse pulse;
  pulse = make_pulse(channel, count, length);
  if (Build == 1) begin
    cs_stream(channel, pulse, collect_release[channel], 0, 0);
  end else begin
    if (channel == 0) digitizer0.send(pulse);
    else digitizer1.send(pulse);
    tb_ingest_packet(channel, count, length);
  end
endtask

// Pulse lengths and periods of both channels, and channel 1 enabled on its ring
task collect_prepare(int log2_size, int log2_slots, logic [31:0] p0);
  collect_stop = 0;
  collect_release[1] = CollectFirstCount1;
  collect_length[0] = 1 << log2_size;
  collect_length[1] = 1 << CollectLog2Nr1;
  collect_end_count[0] = p0 + (1 << log2_slots);
  collect_end_count[1] = CollectFirstCount1 + (1 << CollectLog2Slots1);
  collect_next[1] = CollectFirstCount1;
  for (int channel = 0; channel < 2; channel++) begin
    collect_sent[channel] = 0;
    collect_cut[channel] = 0;
    collect_period[channel] = collect_mode == CollectPaced ?
        int'(longint'(CollectPeriodCycles) * collect_length[channel] / CollectPeriodSamples) : 0;
  end
  if (collect_mode == CollectOff) return;

  channel_setup(1, CollectLog2Nr1, CollectLog2Slots1, RING1, STATUS1);
  if (Build == 1)
    void'(tb_cs_ingest_init(1, CollectLog2Nr1, CollectLog2Slots1, RING1, STATUS1, 64, 16));
  else tb_ingest_init(1, CollectLog2Nr1, CollectLog2Slots1, RING1, STATUS1, 64, 16);
  move_release(1, CollectFirstCount1);
  tb_ingest_release(1, CollectFirstCount1);
  channel_enable(1, 1);
  digitizer1.send(make_pulse(1, 32'hDEAD_0000, 32));
  for (int channel = 0; channel < 2; channel++)
    if (collect_period[channel] == 0)
      $display(
          "%s: channel %0d sends pulses of %0d samples back to back",
          test_name,
          channel,
          collect_length[channel]
      );
    else
      $display(
          "%s: channel %0d sends a pulse of %0d samples every %0d cycles",
          test_name,
          channel,
          collect_length[channel],
          collect_period[channel]
      );
endtask

// Pulses of one channel until the stop, each period or back to back. A CS
// channel stops at a group boundary, so its last group is written out. The
// ring limit cuts the stream before a pulse could overwrite a slot in use.
task collect_channel(int channel);
  longint due;
  int queued;

  if (collect_mode == CollectOff) return;
  due = cycle;
  forever begin
    if (collect_stop && (Build == 0 || collect_next[channel][1:0] == 0)) break;
    if (collect_next[channel] == collect_end_count[channel]) begin
      collect_cut[channel] = 1;
      break;
    end
    collect_send(channel, collect_next[channel], collect_length[channel]);
    collect_next[channel]++;
    collect_sent[channel]++;

    // Back to back, two pulses queued keep the port busy
    if (collect_period[channel] == 0) begin
      do begin
        @(posedge clk);
        queued = channel == 0 ? digitizer0.pulses.size() : digitizer1.pulses.size();
      end while (queued >= 2 && !collect_stop);
    end else begin
      due += collect_period[channel];
      while (cycle < due && !collect_stop) @(posedge clk);
    end
  end
endtask

// Beats that each port takes from the job's start to its end
function void collect_mark(bit at_end);
  longint beats;
  for (int channel = 0; channel < 2; channel++) begin
    beats = channel == 0 ? digitizer0.beats_sent : digitizer1.beats_sent;
    collect_beats[channel] = at_end ? beats - collect_beats[channel] : beats;
  end
endfunction

function void collect_report(longint cycles);
  if (collect_mode == CollectOff) return;
  for (int channel = 0; channel < 2; channel++) begin
    $display("%s: channel %0d took %0d beats in the job's %0d cycles, %.4f per cycle", test_name,
             channel, collect_beats[channel], cycles,
             real'(collect_beats[channel]) / real'(cycles));
  end
endfunction

// Both channels finished, then every counter, ring and slot status word
// against the ingest model, with no pulse dropped
task collect_finish();
  tb_stats_t stats;
  logic [31:0] status;
  bit ok;

  if (collect_mode == CollectOff) return;
  for (int channel = 0; channel < 2; channel++) begin
    $display("%s: channel %0d sent %0d pulses beside the job, up to count 0x%08h", test_name,
             channel, collect_sent[channel], collect_next[channel] - 1);
    check(!collect_cut[channel], $sformatf(
          "channel %0d reached the end of its free slots before the job ended", channel));
    check(collect_sent[channel] > 0, $sformatf("channel %0d sent pulses", channel));
    wait_ingest(channel, collect_next[channel] - 1, 4_000_000, ok);
    check(ok, $sformatf("channel %0d finished its pulses", channel));
    read_stats(channel, stats);
    check_equal(stats.overflows, 0, $sformatf("ch%0d OVERFLOWS", channel));
    if (Build == 1) cs_ingest_check(channel, "collection");
    else stats_compare(channel, "collection");
  end
  reg_read("IRQ_STATUS", status);
  check_equal(get("IRQ_STATUS.OVERFLOW0", status) | get("IRQ_STATUS.OVERFLOW1", status), 0,
              "IRQ_STATUS.OVERFLOW0 and OVERFLOW1");
endtask

// Job cycles from the first pass start to the completion interrupt, and of
// each pass from STATUS.PASS. We read STATUS every 64 cycles only, since back
// to back reads added about 15 % to the CPU time of a 2,048 x 2,048 run.
task collect_time_job(int log2_size, output longint cycles);
  logic [31:0] status;
  longint start;
  longint pass_start;
  longint finish_cycle;
  int pass;
  real pixels;

  pixels = real'(longint'(1) << (2 * log2_size));
  do begin
    reg_read("STATUS", status);
  end while (get(
      "STATUS.PASS", status
  ) == 0 && get(
      "STATUS.DONE_COUNT", status
  ) == 0 && cycle < watchdog_limit);
  start = cycle - 2;
  collect_mark(0);
  pass = get("STATUS.PASS", status);
  pass_start = start;
  fork
    begin
      while (!irq && cycle < watchdog_limit) @(posedge clk);
      finish_cycle = cycle;
      collect_mark(1);
    end
    begin
      while (!irq && cycle < watchdog_limit) begin
        wait_cycles(64);
        reg_read("STATUS", status);
        if (get("STATUS.PASS", status) != pass || irq) begin
          if (pass != 0)
            $display(
                "%s: pass %s in %0d cycles, %.3f cycles per pixel",
                test_name,
                pass_names[pass%11],
                cycle - pass_start,
                real'(cycle - pass_start) / pixels
            );
          pass = get("STATUS.PASS", status);
          pass_start = cycle;
        end
      end
    end
  join
  cycles = finish_cycle - start;
  collect_report(cycles);
endtask
