// Ingest from the digitizer ports

function tb_pulse make_pulse(int channel, logic [31:0] count, int length, int stall_pct = 0);
  tb_pulse pulse;
  pulse = new(channel, count, length);
  pulse.stall_pct = stall_pct;
  return pulse;
endfunction

task stream_range(int channel, logic [31:0] first, int count, int length, int stall_pct = 0);
  for (int i = 0; i < count; i++)
    stream(channel, make_pulse(channel, first + i, length, stall_pct));
endtask

task ingest_fresh(int channel);
  ingest_model[channel] = new(channel);
endtask

task ingest_release(int channel, logic [31:0] point);
  move_release(channel, point);
  ingest_model[channel].release_point = point;
endtask

// Simple job around a ring segment, tables hold plain values
function tb_job simple_job(int tag, int channel, logic [31:0] p0, int log2_nr, int log2_np);
  tb_job job;
  job = new();
  job.tag = tag;
  job.channel = channel;
  job.replica = 1;
  job.log2_nr = log2_nr;
  job.log2_np = log2_np;
  job.chirp_length = 32;
  job.aperture = 32;
  job.azimuth_start = 16;
  job.p0 = p0;
  job.work_base = WORK + 40'h1_0000_0000 * channel + 40'h0100_0000 * (tag % 8);
  job.out_base = OUTPUT + 40'h1_0000_0000 * channel + 40'h0100_0000 * (tag % 8);
  job.out_stride = ((job.output_samples() * 8 + 63) / 64) * 64;
  job.rtable_base = TABLES;
  job.atable_base = TABLES + 40'h4_0000;
  job.dce_base = TABLES + 40'h8_0000 + 40'h1000 * (tag % 64);
  foreach (job.geo[i]) job.geo[i] = 0;
  return job;
endfunction

task load_plain_tables();
  for (int i = 0; i < 2 * 16384; i++)
    tb_mem_write32(TABLES + 4 * i, i % 2 == 0 ? 32'h3F80_0000 : 32'h0);
  for (int i = 0; i < 16384; i++) tb_mem_write32(TABLES + 40'h4_0000 + 4 * i, 32'h3F80_0000);
endtask

task test_ingest();
  tb_pulse pulse;
  logic [31:0] value;
  bit ok;
  tb_record_t record;
  int slot;

  set_watchdog(6_000_000);
  reset_all(8);
  ingest_fresh(0);
  ingest_fresh(1);
  ingest_configure(0, 8, 6, RING0, STATUS0, 8, 4);
  ingest_configure(1, 9, 5, RING1, STATUS1, 64, 16);
  ingest_release(0, 100);
  ingest_release(1, 32'h0002_0000);
  reg_write("IRQ_ENABLE", irq_all());

  // Channel 0 starts in the middle of a pulse, channel 1 between pulses
  channel_enable(0, 1);
  channel_enable(1, 1);
  pulse = make_pulse(0, 32'h1234_5678, 150);
  pulse.header = 0;
  stream(0, pulse);
  stream(1, make_pulse(1, 32'h0001_0005, 512));

  // Channel 0: stalls, short and long pulses, a gap, duplicates
  stream(0, make_pulse(0, 100, 256));
  pulse = make_pulse(0, 101, 256, 30);
  pulse.stall_at = 128;
  pulse.stall_cycles = 200;
  stream(0, pulse);
  stream(0, make_pulse(0, 102, 100));
  stream(0, make_pulse(0, 103, 300, 10));
  stream(0, make_pulse(0, 106, 256));
  stream(0, make_pulse(0, 106, 256));
  stream(0, make_pulse(0, 104, 256));
  stream(0, make_pulse(0, 107, 0));
  stream_range(0, 108, 3, 256, 5);
  stream(0, make_pulse(0, 130, 256));
  stream(0, make_pulse(0, 131, 1));
  stream(0, make_pulse(0, 50, 256));
  stream_range(0, 51, 2, 256);

  // Channel 1: stalls, a gap, a large gap as resynchronization, a restart at 0
  stream_range(1, 32'h0001_0000, 6, 512, 20);
  stream(1, make_pulse(1, 32'h0001_0010, 512));
  stream(1, make_pulse(1, 32'h0001_0060, 512));
  stream(1, make_pulse(1, 32'h0001_0061, 700));
  stream(1, make_pulse(1, 32'h0000_0000, 512));
  stream_range(1, 1, 3, 512, 10);

  wait_ingest(0, 52, 200_000, ok);
  wait_ingest(1, 3, 200_000, ok);
  ingest_compare(0, "first batch");
  ingest_compare(1, "first batch");
  reg_read("IRQ_STATUS", value);
  check_equal(value, put("IRQ_STATUS.GAP0", 1) | put("IRQ_STATUS.GAP1", 1) | put(
              "IRQ_STATUS.RESYNC0", 1) | put("IRQ_STATUS.RESYNC1", 1),
              "IRQ_STATUS after gaps and resynchronizations");
  reg_write("IRQ_STATUS", 32'hFFFF_FFFF);

  // Count wrap inside a segment, with a gap across the wrap
  ingest_release(0, 32'hFFFF_FFF0);
  stream_range(0, 32'hFFFF_FFF8, 7, 256, 5);
  stream_range(0, 32'h0000_0001, 3, 256);
  wait_ingest(0, 3, 100_000, ok);
  ingest_compare(0, "count wrap");

  // Ingest write error on one slot of channel 1
  slot = (32'h0000_0006 & 31);
  mem.add_error(RING1 + slot * 512 * 4, RING1 + slot * 512 * 4 + 512 * 4 - 1, 0, 1);
  ingest_model[1].error_slot[slot] = 1;
  stream_range(1, 4, 4, 512);
  wait_ingest(1, 7, 100_000, ok);
  mem.clear_errors();
  ingest_model[1].error_slot.delete();
  ingest_compare(1, "write error");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.WRERR1", value), 1, "IRQ_STATUS.WRERR1");
  check_equal(get("IRQ_STATUS.WRERR0", value), 0, "IRQ_STATUS.WRERR0");

  // Ring overflow without a job: the floor limits the ring window
  stream_range(0, 4, 48, 256);
  wait_ingest(0, 51, 200_000, ok);
  ingest_compare(0, "overflow");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.OVERFLOW0", value), 1, "IRQ_STATUS.OVERFLOW0");
  check_equal(get("IRQ_STATUS.OVERFLOW1", value), 0, "IRQ_STATUS.OVERFLOW1");

  // Reset in the middle of a pulse, then the count restarts at 0
  pulse = make_pulse(0, 52, 256);
  pulse.stall_at = 60;
  pulse.stall_cycles = 3000;
  digitizer0.send(pulse);
  wait_cycles(400);
  reset_all(8);
  ingest_fresh(0);
  ingest_fresh(1);
  ingest_configure(0, 8, 6, RING0, STATUS0, 8, 4);
  channel_enable(0, 1);
  pulse = make_pulse(0, 0, 0);
  pulse.header = 0;
  ingest_model[0].packet(pulse);
  stream_range(0, 0, 5, 256, 10);
  wait_ingest(0, 4, 100_000, ok);
  ingest_compare(0, "after reset mid-pulse");

  // Overflow and write error, each flagged on the job that reads the slot
  reset_all(8);
  load_plain_tables();
  ingest_fresh(0);
  ingest_configure(0, 8, 8, RING0, STATUS0, 64, 16);
  channel_enable(0, 1);
  stream(0, make_pulse(0, 32'hFFFF_FFFF, 256));
  reg_write("CTRL", put("CTRL.STEP", 1));
  begin
    tb_job first_job;
    tb_job second_job;
    int pass;
    first_job  = simple_job(11, 0, 0, 8, 8);
    second_job = simple_job(12, 0, 256, 8, 8);
    submit_expect(first_job, 0, slot);
    submit_expect(second_job, 0, slot);
    stream_range(0, 0, 256, 256);
    wait_ingest(0, 255, 400_000, ok);
    wait_hold(400_000, pass, ok);

    // Held after pass R or A, so the release point is still 0
    stream_range(0, 256, 45, 256);
    wait_ingest(0, 300, 200_000, ok);
    reg_read("IRQ_STATUS", value);
    check_equal(get("IRQ_STATUS.OVERFLOW0", value), 1, "OVERFLOW0 while the first job holds");
    reg_write("CTRL", 0);
    command("RESUME");
    wait_job(11, 2_000_000, record);
    check_equal(record.status, 0, "status of the job with a clean segment");
    check_equal(record.slot_bad, 0, "DONE_SLOT_BAD of the job with a clean segment");

    // The rest of the second segment, one slot with a write error
    ingest_model[0].release_point = 256;
    slot = 310 % 256;
    mem.add_error(RING0 + slot * 1024, RING0 + slot * 1024 + 1023, 0, 1);
    ingest_model[0].error_slot[slot] = 1;
    stream_range(0, 301, 211, 256);
    wait_ingest(0, 511, 400_000, ok);
    mem.clear_errors();
    wait_job(12, 2_000_000, record);
    check_equal(get("DONE_STATUS.SLOT_BAD", record.status), 1, "SLOT_BAD of the second job");
    check_equal(record.slot_bad, 46, "DONE_SLOT_BAD of the second job");
  end
  ingest_compare(0, "jobs");
endtask
