// Stops in the output pass by ABORT or an error response, and QUIESCE in every pass

// AW handshakes per ID since the test started
longint stop_aw[5];
bit stop_counting;

task stop_count_writes();
  if (stop_counting) return;
  stop_counting = 1;
  fork
    forever begin
      @(posedge clk);
      if (awvalid && awready && awid < 5) stop_aw[awid]++;
    end
  join_none
endtask

// Second model job on channel 1, with buffers of its own so that the first
// job's area stays apart
localparam longint StopSecondOffset = 40'h1_0000_0000;

task stop_second_setup(logic [31:0] p0, output tb_job job);
  bit ok;
  if (tb_chain_setup(
          1,
          0,
          1,
          8,
          8,
          9,
          p0,
          RING1,
          STATUS1,
          WORK + ModelOffset + StopSecondOffset,
          OUTPUT + ModelOffset + StopSecondOffset,
          TABLES + ModelOffset + StopSecondOffset,
          seed
      ) != 0)
    check(0, "model setup of the channel 1 job failed");
  channel_setup(1, 8, 9, RING1, STATUS1);
  move_release(1, p0);
  channel_enable(1, 1);
  for (int row = -1; row < 256; row++)
    digitizer1.send(make_pulse(1, row < 0 ? p0 - 2 : p0 + row, row < 0 ? 4 : 0));
  wait_ingest(1, p0 + 255, 256 * (128 + 64) + 100_000, ok);
  tb_chain_preload();
  job = chain_job(1, 8, p0);
  job.work_base = WORK + ModelOffset + StopSecondOffset;
  job.out_base = OUTPUT + ModelOffset + StopSecondOffset;
endtask

function tb_job stop_power(tb_job job);
  job.format = 1;
  job.looks_range = 3;
  job.looks_azimuth = 5;
  job.out_scale = tb_chain_float_word(1.0 / 15.0);
  tb_chain_format(job.format, job.looks_range, job.looks_azimuth, job.out_scale);
  job.out_stride = int'(tb_chain_get("out_stride"));
  return job;
endfunction

// Output beats of a power binary32 job: whole 64-byte blocks of every row
function longint stop_output_beats(tb_job job);
  int rows;
  int row_bytes;
  rows = job.valid_cells() / job.looks_range;
  row_bytes = job.output_samples() / job.looks_azimuth * 4;
  return longint'(rows) * ((row_bytes + 63) / 64) * 2;
endfunction

// Words of the SLC-sized area of a power job that lie outside its rows and
// no longer hold the fill, and words inside the rows that were written
task stop_area_census(tb_job job, output longint outside, output longint written);
  int rows;
  int row_bytes;
  longint address;
  outside = 0;
  written = 0;
  rows = job.valid_cells() / job.looks_range;
  row_bytes = job.output_samples() / job.looks_azimuth * 4;
  for (int row = 0; row < job.valid_cells(); row++) begin
    for (int offset = 0; offset < job.out_stride; offset += 4) begin
      address = job.out_base + longint'(row) * job.out_stride + offset;
      if (row < rows && offset < row_bytes) begin
        if (tb_mem_read32(address) != OutputFill) written++;
      end else if (tb_mem_read32(address) != OutputFill) begin
        outside++;
      end
    end
  end
endtask

// A channel 0 power job (3 x 5 looks, binary32) is compared with the model
// up to its hold after pass C, then ABORT0 lands in its output pass with
// output bursts in flight. A channel 0 job queued behind it is removed and a
// channel 1 power job of the same format follows. The removed job's record
// comes first, then the stopped job's with ABORTED alone, and both come only
// after every write of the stopped job has its B. No output burst follows
// until the channel 1 job reaches its own output pass, which must match the
// model bit for bit, so nothing of the stopped pass may leak into it.
task test_abort_output();
  tb_job first;
  tb_job second;
  tb_job queued;
  tb_record_t record;
  logic [31:0] p0;
  logic [31:0] p0_second;
  logic [31:0] status;
  logic [31:0] value;
  longint total_beats;
  longint base_beats;
  longint target_beats;
  longint beats_at_abort;
  longint aw_out_at_record;
  longint outside;
  longint written;
  int first_slot;
  int second_slot;
  int queued_slot;
  int next;
  int pass;
  int slot_bad;
  int tags[$];
  logic [31:0] statuses[$];
  bit ok;

  set_watchdog(6_000_000);
  memory_timing_default();
  reset_all(8);
  stop_count_writes();
  reg_write("CTRL", put("CTRL.STEP", 1));
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.JOB_DONE", 1) | put("IRQ_STATUS.JOB_ERROR", 1));

  // First job and the filler queued behind it
  p0 = 32'h0000_2000;
  p0_second = 32'h0000_6000;
  small_model_setup(0, p0, first);
  first = stop_power(first);
  first.tag = 16'h0901;
  total_beats = stop_output_beats(first);
  tb_chain_fill(first.out_base, longint'(first.valid_cells()) * first.out_stride, OutputFill);
  submit_expect(first, 0, first_slot);
  queued = jobq_filler(16'h0903, 0, 0);
  submit_expect(queued, 0, queued_slot);

  // Passes R to C against the model
  next = 0;
  pass = 0;
  while (pass != 5) begin
    wait_hold(2_000_000, pass, ok);
    if (!ok) return;
    reg_read("STATUS", status);
    check_equal(get("STATUS.SLOT", status), first_slot, "slot of the held job");
    model_compare(next, pass, "stopped job");
    if (pass != 5) begin
      command("RESUME");
      wait_cycles(64);
    end
  end
  slot_bad = tb_chain_slot_bad();

  // The filler's P0 is the smallest pending one once the raw pass is done
  reg_read("CH0_RELEASE", value);
  check_equal(value, queued.p0, "CH0_RELEASE with the filler queued");

  // Channel 1 job behind both, on the same format
  stop_second_setup(p0_second, second);
  second = stop_power(second);
  second.tag = 16'h0902;
  tb_chain_fill(second.out_base, longint'(second.valid_cells()) * second.out_stride, OutputFill);
  submit_expect(second, 0, second_slot);

  // ABORT0 once a random share of the output is written, with bursts open
  base_beats = write_beats_done[3];
  target_beats = base_beats + total_beats * $urandom_range(60, 20) / 100;
  command("RESUME");
  while (write_beats_done[3] < target_beats || write_bursts[3].size() == 0) begin
    @(negedge clk);
    if (cycle > watchdog_limit - 10) return;
  end
  command("ABORT0");
  beats_at_abort = write_beats_done[3] - base_beats;
  $display("%s: ABORT0 at cycle %0d after %0d of %0d output beats, %0d output bursts open",
           test_name, cycle, beats_at_abort, total_beats, write_bursts[3].size());
  check(beats_at_abort < total_beats, "ABORT0 missed the output pass");

  // Removed job first, then the stopped one, with nothing left on the port
  jobq_records.delete();
  while (jobq_records.size() < 2 && cycle < watchdog_limit - 1000) begin
    reg_read("STATUS", status);
    if (get("STATUS.DONE_COUNT", status) != 0) begin
      if (jobq_records.size() == 1) begin
        check_equal(write_bursts[3].size(), 0, "output bursts without B at the stopped job's record");
        check_equal(write_bursts[2].size(), 0, "pass bursts without B at the stopped job's record");
        aw_out_at_record = stop_aw[3];
      end
      pop_record(record);
      jobq_records.push_back(record);
    end
  end
  check_equal(jobq_records.size(), 2, "records after ABORT0");
  tags = '{queued.tag, first.tag};
  statuses = '{aborted(), aborted()};
  jobq_expect(tags, statuses, "ABORT0 in the output pass");
  if (jobq_records.size() == 2) begin
    check(jobq_records[0].slot == queued_slot && jobq_records[0].channel == 0, $sformatf(
          "removed job's record: slot %0d channel %0d", jobq_records[0].slot,
          jobq_records[0].channel));
    check(jobq_records[1].slot == first_slot && jobq_records[1].channel == 0, $sformatf(
          "stopped job's record: slot %0d channel %0d", jobq_records[1].slot,
          jobq_records[1].channel));
    check_equal(jobq_records[1].slot_bad, slot_bad, "DONE_SLOT_BAD of the stopped job");
    check_equal(jobq_records[1].nonfinite, 0, "DONE_NONFINITE of the stopped job");
  end
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.JOB_ERROR", value), 1, "JOB_ERROR after ABORT0");
  check_equal(get("IRQ_STATUS.JOB_DONE", value), 0, "JOB_DONE after ABORT0");
  reg_write("IRQ_STATUS", value);

  // Channel 0 has no pending job left, so RP falls back to the floor
  reg_read("CH0_RELEASE", value);
  check_equal(value, p0 + first.pulses() - first.aperture, "CH0_RELEASE after ABORT0");

  // The stopped job wrote inside its own rows only
  stop_area_census(first, outside, written);
  $display("%s: stopped job wrote %0d words of its rows", test_name, written);
  check(outside == 0, $sformatf("%0d words outside the stopped job's rows changed", outside));
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUEUE_COUNT", status), 1, "QUEUE_COUNT after ABORT0");

  // The channel 1 job at every pass, and no output burst before its pass D
  next = 0;
  pass = 0;
  while (pass != 5) begin
    wait_hold(2_000_000, pass, ok);
    if (!ok) return;
    reg_read("STATUS", status);
    check_equal(get("STATUS.SLOT", status), second_slot, "slot of the channel 1 job");
    model_compare(next, pass, "channel 1 job");
    if (pass != 5) begin
      command("RESUME");
      wait_cycles(64);
    end
  end
  check_equal(stop_aw[3], aw_out_at_record, "output bursts between the stop and the next output pass");
  command("RESUME");
  wait_job(second.tag, 2_000_000, record);
  model_compare(next, 6, "channel 1 job");
  model_record = record;
  check_equal(record.status, 0, "record status of the channel 1 job");
  check(record.slot == second_slot && record.channel == 1, $sformatf(
        "channel 1 job's record: slot %0d channel %0d", record.slot, record.channel));
  check_equal(record.slot_bad, tb_chain_slot_bad(), "DONE_SLOT_BAD of the channel 1 job");
  power_results(second);
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.JOB_DONE", value), 1, "JOB_DONE after the channel 1 job");

  // Nothing more on the port
  wait_cycles(2000);
  reg_read("STATUS", status);
  check_equal(status & (put("STATUS.IDLE", 1) | field_mask("STATUS.QUEUE_COUNT") |
              field_mask("STATUS.DONE_COUNT")), put("STATUS.IDLE", 1), "STATUS at the end");
  check_equal(mem.outstanding(), 0, "transactions outstanding at the end");
endtask

// Buffers of the stopped power jobs, apart from the model job's
localparam longint StopPowerOffset = 40'h2_0000_0000;

typedef enum int {
  StopAbort,
  StopWriteError,
  StopReadError
} stop_kind_t;

typedef struct {
  int format;
  int looks_range;
  int looks_azimuth;
  stop_kind_t kind;
} stop_case_t;

// Format, looks and stop of each stopped job, in turn
function stop_case_t stop_case(int index);
  stop_case_t stop;
  case (index % 8)
    0: stop = '{1, 3, 5, StopAbort};
    1: stop = '{2, 8, 8, StopWriteError};
    2: stop = '{1, 2, 3, StopAbort};
    3: stop = '{2, 1, 8, StopReadError};
    4: stop = '{1, 8, 1, StopAbort};
    5: stop = '{2, 5, 2, StopWriteError};
    6: stop = '{1, 4, 4, StopReadError};
    default: stop = '{2, 3, 7, StopAbort};
  endcase
  return stop;
endfunction

function string stop_case_name(stop_case_t stop);
  string kinds[3] = '{"ABORT", "write error", "read error"};
  string format;
  if (stop.format == 1) format = "binary32";
  else format = "uint16";
  return $sformatf("%0d x %0d looks, %s, %s", stop.looks_range, stop.looks_azimuth, format,
                   kinds[stop.kind]);
endfunction

// Model job of the segment in a power format. The model is left on the job
// set up last.
function tb_job stop_power_job(tb_job base, stop_case_t stop, real mean_power, int tag,
                               longint offset);
  tb_job job;
  job = new base;
  job.tag = tag;
  job.format = stop.format;
  job.looks_range = stop.looks_range;
  job.looks_azimuth = stop.looks_azimuth;
  if (stop.format == 1)
    job.out_scale = tb_chain_float_word(1.0 / (job.looks_range * job.looks_azimuth));
  else
    job.out_scale = tb_chain_float_word(0.8 * 65535.0 / (job.looks_range * job.looks_azimuth *
                                                         mean_power));
  tb_chain_format(job.format, job.looks_range, job.looks_azimuth, job.out_scale);
  job.out_stride = int'(tb_chain_get("out_stride"));
  job.work_base += offset;
  job.out_base += offset;
  job.dce_base += offset;
  if (Build != 0) job.aux_base += offset;
  return job;
endfunction

// Words of a power job's output area outside its rows that no longer hold
// the fill
function longint stop_outside_rows(tb_job job);
  int rows;
  int row_bytes;
  longint address;
  longint outside;
  rows = job.valid_cells() / job.looks_range;
  row_bytes = job.output_samples() / job.looks_azimuth * (job.format == 2 ? 2 : 4);
  outside = 0;
  for (int row = 0; row < job.valid_cells(); row++) begin
    for (int offset = 0; offset < job.out_stride; offset += 4) begin
      address = job.out_base + longint'(row) * job.out_stride + offset;
      if ((row >= rows || offset >= row_bytes) && tb_mem_read32(address) != OutputFill) outside++;
    end
  end
  return outside;
endfunction

// The job to be stopped, run to the hold before its output pass. An error
// response is armed there on one row of its output or one cell pair of its
// work buffer, or ABORT0 lands at a random cycle of the output pass.
task stop_power_run(tb_job job, int slot, stop_case_t stop, int slot_bad, string what,
                    output bit met);
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] mask;
  logic [31:0] expected;
  logic [ 1:0] resp;
  longint low;
  longint high;
  longint outside;
  longint start;
  int output_pass;
  int pass;
  int place;
  int delay;
  int flushes;
  string where;
  bit ok;

  met = 0;
  output_pass = program_pass(program_length() - 1);
  do begin
    wait_hold(2_000_000, pass, ok);
    if (!ok) return;
    reg_read("STATUS", status);
    check_equal(get("STATUS.SLOT", status), slot, {what, ": slot of the held job"});
    if (pass != program_pass(program_length() - 2)) begin
      command("RESUME");
      wait_cycles(64);
    end
  end while (pass != program_pass(program_length() - 2));

  resp = $urandom_range(1) ? 2'b11 : 2'b10;
  if (stop.kind == StopWriteError) begin
    place = $urandom_range(job.valid_cells() / job.looks_range - 1);
    low   = job.out_base + longint'(place) * job.out_stride;
    high  = low + job.output_samples() / job.looks_azimuth * (job.format == 2 ? 2 : 4) - 1;
    mem.add_error(low, high, 0, 1, resp);
  end else if (stop.kind == StopReadError) begin
    place = $urandom_range(job.valid_cells() / 2 - 1, 1);
    low   = job.work_base + longint'(place) * job.pulses() * 16;
    high  = low + job.pulses() * 16 - 1;
    mem.add_error(low, high, 1, 0, resp);
  end
  flushes = dut.u_out.u_power.u_range.u_power_chk.sample_at_flush;
  command("RESUME");

  if (stop.kind == StopAbort) begin
    start = cycle;
    do begin
      reg_read("STATUS", status);
    end while (get("STATUS.PASS", status) != output_pass && cycle - start < 10_000);
    check_equal(get("STATUS.PASS", status), output_pass, {what, ": output pass started"});
    delay = $urandom_range(job.valid_cells() * job.pulses() * 9 / 20);
    wait_cycles(delay);
    command("ABORT0");
    where = $sformatf("ABORT0 %0d cycles into pass %s", delay, pass_names[output_pass]);
  end else if (stop.kind == StopWriteError) begin
    where = $sformatf("error response on output row %0d at 0x%0h", place, low);
  end else begin
    where = $sformatf("error response on cell pair %0d at 0x%0h", place, low);
  end

  wait_job(job.tag, 1_000_000, record);
  met = dut.u_out.u_power.u_range.u_power_chk.sample_at_flush != flushes;
  if (met) where = {where, ", met a sample"};
  $display("%s: %s, %s", test_name, what, where);
  mask = put("DONE_STATUS.ABORTED", 1) | put("DONE_STATUS.READ_ERR", 1) |
      put("DONE_STATUS.WRITE_ERR", 1) | field_mask("DONE_STATUS.ERR_RESP");
  case (stop.kind)
    StopAbort: expected = aborted();
    StopWriteError: expected = put("DONE_STATUS.WRITE_ERR", 1) | put("DONE_STATUS.ERR_RESP", resp);
    default: expected = put("DONE_STATUS.READ_ERR", 1) | put("DONE_STATUS.ERR_RESP", resp);
  endcase
  check_equal(record.status & mask, expected, {what, ": stop bits of the record"});
  check(record.slot == slot && record.channel == job.channel, $sformatf(
        "%s: record slot %0d channel %0d", what, record.slot, record.channel));
  if (slot_bad >= 0) check_equal(record.slot_bad, slot_bad, {what, ": DONE_SLOT_BAD"});
  if (stop.kind != StopAbort) begin
    check_equal(record.error_address, mem.first_error_address, {what, ": DONE_ERR_ADDR"});
    check(record.error_address >= low && record.error_address <= high, $sformatf(
          "%s: DONE_ERR_ADDR 0x%0h outside 0x%0h to 0x%0h", what, record.error_address, low, high));
  end
  mem.clear_errors();

  // Writes owed are completed, and nothing lands outside the rows
  start = cycle;
  do begin
    wait_cycles(64);
    reg_read("STATUS", status);
  end while (get("STATUS.IDLE", status) == 0 && cycle - start < 100_000);
  check_equal(get("STATUS.IDLE", status), 1, {what, ": STATUS.IDLE after the record"});
  check_equal(mem.outstanding(), 0, {what, ": transactions outstanding after the record"});
  outside = stop_outside_rows(job);
  check(outside == 0, $sformatf("%s: %0d words outside the rows changed", what, outside));
endtask

// Stops drawn past the planned ones while a kind has not met a sample
localparam int StopPowerExtra = 8;

// Power jobs of both formats and several looks on channel 0, each stopped in
// its output pass by ABORT0 at a random cycle or by an error response on a
// random row or cell pair. Each segment carries the job that follows the
// previous stop, with the same format, and then the next job to be stopped,
// since a stop releases the segment. The following job must match the model
// at every pass and over its whole output area. lip_out_power_chk counts the
// stops that met a sample on its way into the power path, and at least one
// ABORT0 and one error response must have. Whether a stop meets one depends
// on the seed, so after the planned stops (+stops, 8 by default) we keep
// drawing stops of the kind still missing, up to StopPowerExtra more, and the
// test fails if a kind has met no sample by then.
task test_stop_power();
  stop_case_t stop;
  stop_case_t previous;
  tb_job base;
  tb_job follow;
  tb_job stopped;
  tb_record_t record;
  logic [31:0] p0;
  real mean_power;
  int stops;
  int drawn;
  int index;
  int follow_slot;
  int stopped_slot;
  int slot_bad;
  int met_abort;
  int met_error;
  bit stopping;
  bit met;
  string what;

  stops = 8;
  void'($value$plusargs("stops=%d", stops));
  set_watchdog(longint'(stops + 1) * 1_500_000);
  memory_timing_default();
  reset_all(8);
  reg_write("CTRL", put("CTRL.STEP", 1));
  met_abort = 0;
  met_error = 0;
  drawn = 0;
  index = 0;
  stopping = 1;

  // A segment that stopped a job is followed by one more
  p0 = 32'h0000_2000;
  for (int segment = 0; stopping; segment++) begin
    jobq_model_setup(p0, base);
    mean_power = tb_chain_mean_power();
    check(mean_power > 0.0, $sformatf("mean SLC power %g from the model", mean_power));

    // Planned stops in table order, then only the kinds still missing
    stopping = segment < stops ||
        (segment < stops + StopPowerExtra && (met_abort == 0 || met_error == 0));
    if (stopping) begin
      stop = stop_case(index);
      if (segment >= stops) begin
        while (stop.kind == StopAbort ? met_abort > 0 : met_error > 0) begin
          index++;
          stop = stop_case(index);
        end
        set_watchdog(longint'(segment + 2) * 1_500_000);
      end
      index++;
    end

    // The model is set up last for the job that follows the previous stop
    if (stopping) begin
      stopped = stop_power_job(base, stop, mean_power, 16'h0D00 + segment, StopPowerOffset);
      tb_chain_fill(stopped.out_base, longint'(stopped.valid_cells()) * stopped.out_stride,
                    OutputFill);
    end
    if (segment > 0) begin
      follow = stop_power_job(base, previous, mean_power, 16'h0E00 + segment, 0);
      tb_chain_fill(follow.out_base, longint'(follow.valid_cells()) * follow.out_stride,
                    OutputFill);
      submit_expect(follow, 0, follow_slot);
    end
    if (stopping) submit_expect(stopped, 0, stopped_slot);

    slot_bad = -1;
    if (segment > 0) begin
      what = {"after ", stop_case_name(previous)};
      fault_model_run(follow_slot, follow.tag, 2_000_000, what, record);
      check_equal(record.status, model_status(), {what, ": record status"});
      check_equal(record.slot_bad, tb_chain_slot_bad(), {what, ": DONE_SLOT_BAD"});
      check_equal(record.nonfinite, tb_chain_get("nonfinite"), {what, ": DONE_NONFINITE"});
      check_equal(tb_chain_compare_area(follow.out_base, longint'(follow.valid_cells()) *
                                        follow.out_stride), 0, {what, ": output area"});
      slot_bad = tb_chain_slot_bad();
    end
    if (stopping) begin
      stop_power_run(stopped, stopped_slot, stop, slot_bad, stop_case_name(stop), met);
      if (met && stop.kind == StopAbort) met_abort++;
      if (met && stop.kind != StopAbort) met_error++;
      previous = stop;
      drawn++;
    end
    p0 += 32'(base.pulses());
  end

  $display("%s: %0d ABORT0 and %0d error responses of %0d stops (%0d planned) met a sample",
           test_name, met_abort, met_error, drawn, stops);
  check(met_abort > 0, "no ABORT0 met a sample on its way into the power path");
  check(met_error > 0, "no error response met a sample on its way into the power path");
endtask

// Episodes of QUIESCE by where they landed
int quiesce_hits[string];
int quiesce_resumes;

// QUIESCE until STATUS.QUIESCED, a random stall with no new AR or AW, then
// QUIESCE cleared. With resume set, RESUME is written while quiesced.
task quiesce_episode(bit resume, string what);
  logic [31:0] status;
  logic [31:0] value;
  longint reads;
  longint writes;
  string where;
  bit ok;
  reg_write("CTRL", put("CTRL.STEP", 1) | put("CTRL.QUIESCE", 1));
  wait_field("STATUS.QUIESCED", 1, 100_000, what, ok);
  if (!ok) return;
  check_equal(mem.outstanding(), 0, {what, ": transactions outstanding at QUIESCED"});
  reads  = mem.ar_count;
  writes = mem.aw_count;
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.QUIESCED", value), 1, {what, ": IRQ_STATUS.QUIESCED"});
  clear_irq("QUIESCED");
  if (resume) begin
    command("RESUME");
    quiesce_resumes++;
  end

  // The raw pass is shown while it waits for ingest
  reg_read("STATUS", status);
  where = pass_names[get("STATUS.PASS", status) % 11];
  if (where == "A" && !digitizer0.idle()) where = "ingest";
  if (!quiesce_hits.exists(where)) quiesce_hits[where] = 0;
  quiesce_hits[where]++;
  wait_cycles($urandom_range(1200, 16));
  check(mem.ar_count == reads && mem.aw_count == writes, $sformatf(
        "%s, %s: %0d AR and %0d AW while quiesced", what, where, mem.ar_count - reads,
        mem.aw_count - writes));
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUIESCED", status), 1, {what, ": STATUS.QUIESCED before the clear"});
  reg_write("CTRL", put("CTRL.STEP", 1));
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUIESCED", status), 0, {what, ": STATUS.QUIESCED after the clear"});
endtask

// A 256 x 256 model job with STEP set, its segment streamed from the port
// after SUBMIT. QUIESCE is set at random times while the segment streams in
// and in every pass, and right after or before each RESUME so that the short
// passes R and W are met too. Each QUIESCE must drain the port and stall the
// job and ingest without loss, so every pass still matches the model bit for
// bit, the ring holds every pulse and the record is the model's.
task test_quiesce_passes();
  tb_job job;
  tb_record_t record;
  tb_stats_t stats;
  logic [31:0] p0;
  logic [31:0] status;
  longint start;
  longint next_quiesce;
  int slot;
  int next;
  int pass;
  int episodes;
  bit done;
  string names[7] = '{"ingest", "R", "A", "W", "B", "C", "D"};

  set_watchdog(3_000_000);
  memory_timing_default();
  reset_all(8);
  reg_write("CTRL", put("CTRL.STEP", 1));
  p0 = 32'h0000_3000;
  jobq_model_prepare(p0, job);
  job.tag = 16'h0A01;
  submit_expect(job, 0, slot);
  jobq_model_stream(p0);

  // Pass R starts without a hold before it
  wait_cycles($urandom_range(40, 0));
  quiesce_episode(0, "QUIESCE after SUBMIT");
  start = cycle;
  next = 0;
  done = 0;
  episodes = 1;
  next_quiesce = cycle + $urandom_range(1500, 200);
  while (!done && cycle - start < 2_500_000) begin
    reg_read("STATUS", status);
    if (get("STATUS.DONE_COUNT", status) != 0) begin
      pop_record(record);
      check_equal(record.tag, job.tag, "record tag");
      done = 1;
    end else if (get("STATUS.HELD", status) == 1) begin
      pass = get("STATUS.PASS", status);
      check_equal(get("STATUS.SLOT", status), slot, "slot of the held job");
      check(next < 6 && pass == rd_program[next], $sformatf(
            "held after pass %0d with %0d passes done", pass, next));
      model_compare(next, pass, "quiesced job");
      if (next % 2 == 1) begin
        quiesce_episode(1, $sformatf("QUIESCE across RESUME after pass %s", pass_names[pass % 11]));
      end else begin
        command("RESUME");
        wait_cycles($urandom_range(40, 0));
        quiesce_episode(0, $sformatf("QUIESCE after RESUME from pass %s", pass_names[pass % 11]));
      end
      episodes++;
      wait_cycles(64);
      next_quiesce = cycle + $urandom_range(6000, 1500);
    end else if (cycle >= next_quiesce) begin
      quiesce_episode(0, "QUIESCE in a pass");
      episodes++;
      next_quiesce = cycle + $urandom_range(6000, 1500);
    end else begin
      wait_cycles(32);
    end
  end
  check(done, $sformatf("quiesced job did not end in %0d cycles", cycle - start));
  if (!done) return;
  model_compare(next, 6, "quiesced job");
  check_equal(record.status, model_status(), "record status against the model");
  check_equal(record.slot_bad, tb_chain_slot_bad(), "DONE_SLOT_BAD against the model");
  check(record.slot == slot && record.channel == 0, $sformatf("record slot %0d channel %0d",
                                                              record.slot, record.channel));

  // Every place was met
  foreach (quiesce_hits[where]) $display("%s: %0d episodes in %s", test_name, quiesce_hits[where], where);
  foreach (names[i])
    check(quiesce_hits.exists(names[i]), $sformatf("no QUIESCE landed in %s", names[i]));
  check_equal(quiesce_resumes, 3, "RESUME writes while quiesced");

  // Ingest lost nothing. The lead packet is discarded after the enable, and
  // the 256 rows and four empty pulses follow it.
  read_stats(0, stats);
  check_equal(stats.pulses, 260, "PULSES");
  check_equal(stats.samples, 256 * 256, "SAMPLES");
  check_equal(stats.gap_pulses, 0, "GAP_PULSES");
  check_equal(stats.short_pulses, 4, "SHORT");
  check_equal(stats.overflows, 0, "OVERFLOWS");
  check_equal(stats.duplicates, 0, "DUPLICATES");
  check_equal(stats.write_errors, 0, "WRITE_ERRORS");
  check_equal(stats.last_count, p0 + 259, "LAST_COUNT");

  wait_cycles(2000);
  reg_read("STATUS", status);
  check_equal(status & (put("STATUS.IDLE", 1) | field_mask("STATUS.QUEUE_COUNT") |
              field_mask("STATUS.DONE_COUNT")), put("STATUS.IDLE", 1), "STATUS at the end");
  check_equal(mem.outstanding(), 0, "transactions outstanding at the end");
  $display("%s: %0d QUIESCE episodes", test_name, episodes);
endtask

// Fifteen records of aborted channel 1 fillers. The first filler of each
// round is active, so it ends after the queued ones.
task pop_fill_records(int first_tag, ref int tags[$]);
  tb_job filler;
  logic [31:0] status;
  int round_tags[$];
  int slot;
  tags.delete();
  for (int round = 0; round < 2; round++) begin
    round_tags.delete();
    for (int i = 0; i < (round == 0 ? 8 : 7); i++) begin
      filler = jobq_filler(first_tag + 8 * round + i, 1, i);
      submit_expect(filler, 0, slot);
      round_tags.push_back(filler.tag);
    end
    command("ABORT1");
    wait_cycles(100);
    round_tags.push_back(round_tags.pop_front());
    foreach (round_tags[i]) tags.push_back(round_tags[i]);
  end
  reg_read("STATUS", status);
  check_equal(get("STATUS.DONE_COUNT", status), 15, "DONE_COUNT with the filler records");
endtask

// Rise of irq, with JOB_DONE its only enabled source, and the access phase
// of the latest DONE_POP
longint pop_irq_cycle;
longint pop_write_cycle;
bit pop_watching;

task pop_watch();
  logic irq_before;
  if (pop_watching) return;
  pop_watching = 1;
  fork
    forever begin
      @(posedge clk);
      if (irq && !irq_before) pop_irq_cycle = cycle;
      irq_before = irq;
      if (psel && penable && pready && pwrite && paddr == 16'(reg_addr("DONE_POP")))
        pop_write_cycle = cycle;
    end
  join_none
endtask

// DONE_POP swept across the end of a channel 0 job while 15 records wait,
// so that the job's record fills the store. Wherever the pop lands it
// removes the oldest filler record and the job's record comes last: 15
// records must remain, in order. The first try finds how long after the
// last output B the completion interrupt rises, and the others move the
// access phase of DONE_POP from 3 cycles before that rise to 1 after it.
task test_pop_end();
  tb_job job;
  tb_record_t record;
  logic [31:0] p0;
  logic [31:0] status;
  longint base_out;
  longint out_beats;
  longint start;
  longint offset;
  longint offset_low;
  longint offset_high;
  int tags[$];
  int slot;
  int rise;
  int delay;
  bit ok;

  set_watchdog(3_000_000);
  meet_channels();
  pop_watch();
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.JOB_DONE", 1));
  p0 = 32'h200;
  rise = 0;
  offset_low = 1000;
  offset_high = -1000;
  for (int attempt = 0; attempt < 6; attempt++) begin
    pop_fill_records(16'h0C00 + 16 * attempt, tags);
    reg_write("IRQ_STATUS", 32'hFFFF_FFFF);
    job = meet_job(16'h0B00 + attempt, p0);
    meet_stream(0, p0 + 255);
    out_beats = beats(longint'(job.valid_cells()) * job.out_stride);
    base_out = write_beats_done[3];
    submit_expect(job, 0, slot);
    pop_irq_cycle = -1;
    wait_writes(3, base_out + out_beats, -1, 0, 1_000_000, ok);
    if (!ok) return;
    start = cycle;

    if (attempt == 0) begin
      while (pop_irq_cycle < 0 && cycle - start < 2000) @(negedge clk);
      check(pop_irq_cycle >= 0, "no completion interrupt after the last output B");
      rise = int'(pop_irq_cycle - start);
      reg_write("DONE_POP", 1);
      $display("%s: irq rises %0d cycles after the last output B", test_name, rise);
    end else begin
      delay = rise - 5 + attempt;
      if (delay < 0) delay = 0;
      repeat (delay) @(negedge clk);
      reg_write("DONE_POP", 1);
      wait_cycles(20);
      offset = pop_write_cycle - pop_irq_cycle;
      if (offset < offset_low) offset_low = offset;
      if (offset > offset_high) offset_high = offset;
      $display("%s: try %0d, delay %0d, DONE_POP access phase %0d cycles from the irq rise",
               test_name, attempt, delay, offset);
    end

    // The oldest filler went, and the job's record is the sixteenth
    wait_cycles(300);
    reg_read("STATUS", status);
    check_equal(get("STATUS.DONE_COUNT", status), 15, $sformatf("try %0d: DONE_COUNT after DONE_POP",
                                                                  attempt));
    check_equal(get("STATUS.QUEUE_COUNT", status), 0, $sformatf("try %0d: QUEUE_COUNT", attempt));
    void'(tags.pop_front());
    tags.push_back(job.tag);
    for (int i = 0; i < 15; i++) begin
      pop_record(record);
      check(record.valid && record.tag == tags[i], $sformatf(
            "try %0d: record %0d is tag 0x%0h (valid %0d), expected 0x%0h", attempt, i, record.tag,
            record.valid, tags[i]));
      if (i < 14) begin
        check(record.status == aborted() && record.channel == 1, $sformatf(
              "try %0d: filler record %0d status 0x%0h channel %0d", attempt, i, record.status,
              record.channel));
      end else begin
        check(record.status == 0 && record.channel == 0 && record.slot == slot, $sformatf(
              "try %0d: job record status 0x%0h channel %0d slot %0d, expected slot %0d", attempt,
              record.status, record.channel, record.slot, slot));
      end
    end
    reg_read("DONE_TAG", status);
    check_equal(get("DONE_TAG.VALID", status), 0, $sformatf("try %0d: DONE_TAG.VALID at the end",
                                                             attempt));
    p0 = p0 + job.pulses() - job.aperture;
  end
  check(offset_low <= -1 && offset_high >= 1, $sformatf(
        "DONE_POP sweep from %0d to %0d cycles of the irq rise, -1 to 1 wanted", offset_low,
        offset_high));
endtask
