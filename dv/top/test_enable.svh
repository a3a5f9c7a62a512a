// CHn_CTRL.ENABLE against packets that meet its write, compared with the ingest model

// Beats are handled with the new setting from the second cycle after the
// access phase, and the channel's ENABLE input changes in the cycle after
// the access phase. A header taken n cycles after the access phase is
// therefore counted in entry SPAN + n - 1 of the checker's table.
localparam int EnableInputDelay = 1;

function int enable_table(int channel, bit rise, int index);
  if (channel == 0)
    return rise ? dut.u_ingest.u_chan0.u_chk.header_at_rise[index] :
        dut.u_ingest.u_chan0.u_chk.header_at_fall[index];
  return rise ? dut.u_ingest.u_chan1.u_chk.header_at_rise[index] :
      dut.u_ingest.u_chan1.u_chk.header_at_fall[index];
endfunction

// Model side of one channel: RD or CS ingest reference
function void enable_model_packet(int channel, tb_pulse pulse, int kept);
  if (Build == 0) begin
    tb_ingest_packet(channel, pulse.count, kept);
    return;
  end
  for (int i = 0; i < kept; i++) tb_cs_ingest_sample(channel, i, pulse.sample(i));
  tb_cs_ingest_packet(channel, pulse.count, kept, 0, 0, 0);
endfunction

// After ENABLE falls the next header is taken as is
function void enable_model_disable(int channel);
  if (Build == 0) tb_ingest_unsync(channel);
  else tb_cs_ingest_disable(channel);
endfunction

task enable_send(int channel, tb_pulse pulse, bit taken);
  if (channel == 0) digitizer0.send(pulse);
  else digitizer1.send(pulse);
  if (taken) enable_model_packet(channel, pulse, pulse.length);
endtask

task enable_idle(int channel);
  while (!(channel == 0 ? digitizer0.idle() : digitizer1.idle())) wait_cycles(8);
  wait_cycles(8);
endtask

// One ENABLE write with a packet whose header is taken exactly `after`
// cycles after the access phase. Both start at a falling edge: the setup
// phase is then sampled at the next edge and the header `after` edges past
// the access phase.
task enable_timed(int channel, bit enable, tb_pulse pulse, int after, string what);
  int counts_before[5];
  int hits;
  int entry;
  entry = 2 + after - EnableInputDelay;
  for (int i = 0; i < 5; i++) counts_before[i] = enable_table(channel, enable, i);
  enable_idle(channel);
  @(negedge clk);
  fork
    channel_enable(channel, enable);
    begin
      repeat (after) @(negedge clk);
      if (channel == 0) digitizer0.send(pulse);
      else digitizer1.send(pulse);
    end
  join
  enable_idle(channel);
  check_equal(header_cycle[channel] - apb_write_cycle, after, $sformatf(
              "%s: header cycle after the CH%0d_CTRL access phase", what, channel));
  hits = 0;
  for (int i = 0; i < 5; i++) hits += enable_table(channel, enable, i) - counts_before[i];
  check(hits == 1 && enable_table(channel, enable, entry) - counts_before[entry] == 1, $sformatf(
        "%s: checker saw %0d headers near the change, none in entry %0d", what, hits, entry));
endtask

task enable_settle_compare(int channel, logic [31:0] last, string what);
  bit ok;
  enable_idle(channel);
  wait_ingest(channel, last, 400_000, ok);
  if (Build == 0) stats_compare(channel, what);
  else cs_ingest_check(channel, what);
endtask

// Taken pulses from a count on, at least four and up to the end of a CS
// pulse group so that the whole group is written, then compared
task enable_segment(int channel, logic [31:0] first, int cells, string what,
                    output logic [31:0] next);
  logic [31:0] last;
  last = (first + 3) | 3;
  for (logic [31:0] count = first; count != last + 1; count++)
    enable_send(channel, make_pulse(channel, count, cells), 1);
  enable_settle_compare(channel, last, what);
  next = last + 1;
endtask

// Re-enable between packets: a packet while disabled and the packet after
// the enable are both discarded
task enable_again(int channel, logic [31:0] count);
  enable_send(channel, make_pulse(channel, count, 40), 0);
  enable_idle(channel);
  channel_enable(channel, 1);
  wait_cycles(8);
  enable_send(channel, make_pulse(channel, 32'hDEAD_0000, 24), 0);
  enable_idle(channel);
endtask

task test_enable_edge();
  tb_pulse pulse;
  int channel;
  int cells;
  logic [31:0] count;

  set_watchdog(3_000_000);
  memory_timing_default();
  reset_all(8);
  channel = Build == 0 ? 0 : 1;
  cells = 256;
  if (Build == 0) stats_configure(channel, 8, 6, RING0, STATUS0, 64, 16);
  else cs_channel(channel, 8, 7);
  channel_enable(channel, 1);
  enable_send(channel, make_pulse(channel, 32'hDEAD_0000, 24), 0);
  for (count = 0; count < 3; count++) enable_send(channel, make_pulse(channel, count, cells, 5), 1);

  // Falling, header one cycle after the access phase: taken, then cut
  pulse = make_pulse(channel, 3, cells);
  enable_model_packet(channel, pulse, 0);
  enable_timed(channel, 0, pulse, 1, "ENABLE falling, header in the cycle before");
  enable_model_disable(channel);
  enable_again(channel, 4);
  count = 5;
  enable_segment(channel, count, cells, "ENABLE falling, header in the cycle before", count);

  // Falling, header two cycles after: discarded
  enable_timed(channel, 0, make_pulse(channel, count, cells), 2,
               "ENABLE falling, header in the cycle it takes effect");
  enable_model_disable(channel);
  enable_again(channel, count + 1);
  count += 2;
  enable_segment(channel, count, cells, "ENABLE falling, header in the cycle it takes effect", count);

  // Rising, empty packet one cycle after: discarded while disabled, so the
  // channel also discards the next packet through its tlast
  channel_enable(channel, 0);
  enable_model_disable(channel);
  wait_cycles(8);
  enable_send(channel, make_pulse(channel, count, 30), 0);
  enable_timed(channel, 1, make_pulse(channel, count + 1, 0), 1,
               "ENABLE rising, empty packet in the cycle before");
  enable_send(channel, make_pulse(channel, count + 2, cells), 0);
  count += 3;
  enable_segment(channel, count, cells, "ENABLE rising, empty packet in the cycle before", count);

  // Rising, empty packet two cycles after: its own tlast ends the discard
  channel_enable(channel, 0);
  enable_model_disable(channel);
  wait_cycles(8);
  enable_send(channel, make_pulse(channel, count, 30), 0);
  enable_timed(channel, 1, make_pulse(channel, count + 1, 0), 2,
               "ENABLE rising, empty packet in the cycle it takes effect");
  count += 2;
  enable_segment(channel, count, cells, "ENABLE rising, empty packet in the cycle it takes effect", count);
endtask

// RD build: ENABLE falls in the middle of a pulse, which is finished as a
// short pulse of the samples taken before the write took effect
task test_disable_pulse();
  tb_pulse pulse;
  logic [31:0] count;
  int kept[3] = '{100, 1, 255};

  set_watchdog(3_000_000);
  memory_timing_default();
  reset_all(8);
  stats_configure(0, 8, 6, RING0, STATUS0, 64, 16);
  channel_enable(0, 1);
  enable_send(0, make_pulse(0, 32'hDEAD_0000, 24), 0);
  count = 0;
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 3; i++) begin
      enable_send(0, make_pulse(0, count, 256, 5), 1);
      count++;
    end
    pulse = make_pulse(0, count, 256);
    pulse.stall_at = kept[round];
    pulse.stall_cycles = 400;
    enable_send(0, pulse, 0);
    enable_model_packet(0, pulse, kept[round]);
    while (!digitizer0.stalling) @(posedge clk);
    wait_cycles(20);
    channel_enable(0, 0);
    enable_model_disable(0);
    count++;
    enable_again(0, count);
    count++;
  end
  for (int i = 0; i < 4; i++) begin
    enable_send(0, make_pulse(0, count, 256, 5), 1);
    count++;
  end
  enable_settle_compare(0, count - 1, "ENABLE falling in the middle of pulses");
  check_equal(tb_ingest_stat(0, "SHORT"), 3, "model SHORT over three cut pulses");
endtask
