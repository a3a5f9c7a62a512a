// Resets in mid-pass: block and memory together, and QUIESCE then the block alone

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
