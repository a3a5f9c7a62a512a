// Meeting points: firmware requests aimed at the cycle of a pass start, a
// job end and a raw pass completion, and write sources that meet on the port

// Hit counters of the bound checkers by the distance of the request from
// the event, entry 2 being the event's own cycle
int meet_before[5];

function int meet_table(string name, int index);
  if (name == "update") begin
    if (index == 1) return dut.u_seq.u_seq_chk.update_before_start_hits;
    if (index == 2) return dut.u_seq.u_seq_chk.update_at_start_hits;
    if (index == 3) return dut.u_seq.u_seq_chk.update_after_start_hits;
    return 0;
  end
  if (index != 2) return 0;
  if (name == "submit_full") return dut.u_seq.u_seq_chk.submit_full_at_end_hits;
  if (name == "submit_last_free") return dut.u_seq.u_seq_chk.submit_last_free_at_end_hits;
  if (name == "abort") return dut.u_seq.u_seq_chk.abort_at_end_hits;
  if (name == "release") return dut.u_seq.u_seq_chk.release_at_raw_end_hits;
  return dut.u_seq.u_seq_chk.submit_at_end_hits;
endfunction

function void meet_mark(string name);
  for (int i = 0; i < 5; i++) meet_before[i] = meet_table(name, i);
endfunction

// Entry that counted the request since meet_mark, -1 for none
function int meet_hit(string name);
  int hit;
  hit = -1;
  for (int i = 0; i < 5; i++) if (meet_table(name, i) != meet_before[i]) hit = i;
  return hit;
endfunction

// Stops at the falling edge before the edge that takes the B which brings
// the written beats of id_a to total_a, with id_b (if any) at total_b too.
// An APB access started there has its access phase delay + 1 edges later.
task wait_writes(int id_a, longint total_a, int id_b, longint total_b, longint timeout,
                 output bit ok);
  longint start;
  longint done_a;
  longint done_b;
  start = cycle;
  ok = 0;
  while (cycle - start < timeout) begin
    @(negedge clk);
    if (!bvalid || !(bid == id_a || (id_b >= 0 && bid == id_b))) continue;
    if (write_bursts[bid].size() == 0) continue;
    done_a = write_beats_done[id_a] + (bid == id_a ? write_bursts[id_a][0] : 0);
    done_b = id_b < 0 ? 0 : write_beats_done[id_b] + (bid == id_b ? write_bursts[id_b][0] : 0);
    if (done_a >= total_a && (id_b < 0 || done_b >= total_b)) begin
      ok = 1;
      return;
    end
  end
  check(0, $sformatf("no last B of ID %0d at %0d beats in %0d cycles", id_a, total_a, timeout));
endtask

// Distance in cycles from the event to the latest request, from the
// checker's cycle stamps, which places a request that missed the table
function longint meet_offset(string name);
  longint unsigned request;
  longint unsigned event_cycle;
  case (name)
    "update": begin
      request = dut.u_seq.u_seq_chk.update_stamp;
      event_cycle = dut.u_seq.u_seq_chk.start_stamp;
    end
    "abort": begin
      request = dut.u_seq.u_seq_chk.abort_stamp;
      event_cycle = dut.u_seq.u_seq_chk.end_stamp;
    end
    "release": begin
      request = dut.u_seq.u_seq_chk.release_stamp;
      event_cycle = dut.u_seq.u_seq_chk.raw_end_stamp;
    end
    default: begin
      request = dut.u_seq.u_seq_chk.submit_stamp;
      event_cycle = dut.u_seq.u_seq_chk.end_stamp;
    end
  endcase
  return longint'(request - event_cycle);
endfunction

// Next delay: the request moves by its distance from the entry wanted
function int next_delay(int delay, string name, int wanted);
  longint moved;
  moved = delay + (wanted - 2) - meet_offset(name);
  if (moved < 0 || moved > 1000) return 0;
  return int'(moved);
endfunction

function longint beats(longint bytes);
  return bytes / 32;
endfunction

// Ring pulses of channel 0 up to a count, from the count not sent yet
logic [31:0] meet_next_count;

task meet_stream(int channel, logic [31:0] last);
  while (meet_next_count - last - 1 >= 32'h8000_0000) begin
    if (channel == 0) digitizer0.send(make_pulse(0, meet_next_count, 256, 2));
    else digitizer1.send(make_pulse(1, meet_next_count, 256, 2));
    meet_next_count++;
  end
endtask

// UPDATE of AZ_START aimed at the start of the azimuth filter pass (C or
// S2) and again at the start of the output pass (D or S3), one cycle
// before, in and one cycle after each start. The filter pass does not use
// AZ_START, so the output pass must use the first or the second update.
// The RD job is 256 x 256. The CS job stays at 512 x 512, because at 256 x 256
// the S3 start moved by up to 14 cycles between tries and six tries missed
// two of the three cycles.
task test_update_start();
  int wanted[$] = '{1, 2, 3};
  int delay_filter;
  int delay_output;
  int tries;
  tb_job job;
  tb_record_t record;
  logic [31:0] p0;
  logic [31:0] result;
  longint base_ct;
  longint base_dce;
  longint aux_beats;
  longint work_beats;
  longint old_mismatches;
  longint new_mismatches;
  int slot;
  int hit_filter;
  int hit_output;
  int first_start;
  int second_start;
  longint offset_output;
  bit ok;

  set_watchdog(14_000_000);
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  delay_filter = 0;
  delay_output = 0;
  tries = 0;
  while (wanted.size() != 0 && tries < 6) begin
    p0 = 32'h0000_2000 * (tries + 1);
    if (Build == 0) begin
      jobq_model_setup(p0, job);
    end else begin
      if (cs_setup(1, 1, 9, p0, 1) != 0) check(0, "model setup failed");
      job = cs_chain_job(0, 9, p0);
      cs_ingest_segment(9, p0, 1);
    end
    job.tag = 16'h0100 + tries;
    aux_beats = beats(longint'(job.range_cells()) * job.pulses() * 8);
    work_beats = beats(longint'(job.valid_cells()) * job.pulses() * 8);
    base_ct = write_beats_done[2];
    base_dce = write_beats_done[4];
    first_start = job.azimuth_start + 3;
    second_start = job.azimuth_start + 6;
    submit_expect(job, 0, slot);
    reg_write("UPDATE_SLOT", slot);
    reg_write("JOB_AZ_START", first_start);

    // Start of the filter pass: after pass B, or after S1 and its centroid results
    meet_mark("update");
    if (Build == 0) wait_writes(2, base_ct + 2 * work_beats, -1, 0, 2_000_000, ok);
    else wait_writes(2, base_ct + aux_beats, 4, base_dce + beats(job.range_cells() / 4),
                     2_000_000, ok);
    repeat (delay_filter) @(negedge clk);
    command("UPDATE");
    reg_read("UPDATE_RESULT", result);
    wait_cycles(8);
    hit_filter = meet_hit("update");
    check(get("UPDATE_RESULT.OK", result) == 1, $sformatf("first UPDATE: result 0x%08h", result));
    reg_write("JOB_AZ_START", second_start);

    // Start of the output pass
    meet_mark("update");
    wait_writes(2, base_ct + (Build == 0 ? 3 * work_beats : aux_beats + work_beats), -1, 0,
                2_000_000, ok);
    repeat (delay_output) @(negedge clk);
    command("UPDATE");
    reg_read("UPDATE_RESULT", result);
    check(get("UPDATE_RESULT.OK", result) == 1, $sformatf("second UPDATE: result 0x%08h",
                                                           result));
    wait_job(job.tag, 2_000_000, record);
    hit_output = meet_hit("update");
    offset_output = meet_offset("update");
    $display("%s: try %0d, delays %0d and %0d, UPDATE at entries %0d and %0d, %0d cycles from the output pass start",
             test_name, tries, delay_filter, delay_output, hit_filter, hit_output, offset_output);

    // Model passes up to the filter pass, then the output pass with either update
    for (int pass = 0; pass < (Build == 0 ? 4 : 2); pass++)
      void'(tb_chain_pass(Build == 0 ? rd_program[pass] : cs_program[pass], 0));
    check_equal(tb_chain_pass(Build == 0 ? 5 : 9, 1), 0, "filter pass against the model");
    tb_chain_update(int'(job.geo[3]), int'(job.geo[4]), first_start);
    $display("%s: output pass against the first update, then the second if needed", test_name);
    old_mismatches = tb_chain_pass(Build == 0 ? 6 : 10, 1);
    new_mismatches = -1;
    if (old_mismatches != 0) begin
      tb_chain_update(int'(job.geo[3]), int'(job.geo[4]), second_start);
      new_mismatches = tb_chain_pass(Build == 0 ? 6 : 10, 1);
    end
    // The cut-off is the load grant, 29 cycles ahead of the start, so an
    // UPDATE in any aimed cycle comes after it
    if (hit_output inside {[1:3]})
      check(old_mismatches == 0, $sformatf(
            "UPDATE at entry %0d of the output pass start was used by it (%0d words differ)",
            hit_output, old_mismatches));
    else
      check(old_mismatches == 0 || new_mismatches == 0, $sformatf(
            "output pass matches neither update (%0d and %0d words differ)",
            old_mismatches, new_mismatches));
    check_equal(record.status, Build == 0 ? put("DONE_STATUS.SHIFT_SAT", 32'(tb_chain_get(
                "shift_saturated"))) : 0, "record status against the model");

    // Aim the next job at an entry still wanted
    foreach (wanted[i]) begin
      if (wanted[i] == hit_output) begin
        wanted.delete(i);
        break;
      end
    end
    if (wanted.size() != 0) begin
      delay_output = next_delay(delay_output, "update", wanted[0]);
      delay_filter = delay_output;
    end
    tries++;
  end
  check(wanted.size() == 0, $sformatf("%0d of the aimed UPDATE cycles missed", wanted.size()));
endtask

// Plain job of channel 0 over the next segment, its pulses sent
function tb_job meet_job(int tag, logic [31:0] p0);
  tb_job job;
  job = simple_job(tag, 0, p0, 8, 8);
  if (Build != 0) begin
    job.mode = 1;
    job.aux_base = WORK + 40'h0800_0000;
  end
  return job;
endfunction

task meet_channels();
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  channel_setup(0, 8, 11, RING0, STATUS0);
  channel_setup(1, 8, 9, RING1, STATUS1);
  move_release(0, 32'h200);
  channel_enable(0, 1);
  digitizer0.send(make_pulse(0, 32'h1FE, 4));
  meet_next_count = 32'h200;
endtask

// CH0_RELEASE written in the cycle the raw pass of a held job completes,
// once behind the floor that the completion sets and once beyond it
task test_release_raw_end();
  int wanted[$] = '{0, 1};
  int delay;
  int tries;
  tb_job job;
  tb_record_t record;
  logic [31:0] p0;
  logic [31:0] raw_floor;
  logic [31:0] written;
  logic [31:0] value;
  longint base_ct;
  longint base_dce;
  longint raw_beats;
  int slot;
  int pass;
  int hit;
  bit ok;

  set_watchdog(10_000_000);
  meet_channels();
  p0 = 32'h200;
  delay = 0;
  tries = 0;
  while (wanted.size() != 0 && tries < 8) begin
    job = meet_job(16'h0200 + tries, p0);
    job.hold = 1;
    meet_stream(0, Build == 0 ? p0 + 255 : (p0 + 255) | 3);
    raw_beats = beats(longint'(Build == 0 ? job.valid_cells() : job.range_cells()) * 256 * 8);
    raw_floor = p0 + job.pulses() - job.aperture;
    written = wanted[0] == 0 ? raw_floor - 8 : raw_floor + 8;
    base_ct = write_beats_done[2];
    base_dce = write_beats_done[4];
    submit_expect(job, 0, slot);
    meet_mark("release");
    wait_writes(2, base_ct + raw_beats, 4, base_dce + beats(job.range_cells() / 4), 2_000_000, ok);
    repeat (delay) @(negedge clk);
    reg_write("CH0_RELEASE", written);
    wait_hold(1_000_000, pass, ok);
    check_equal(pass, Build == 0 ? 2 : 8, "pass held after");
    reg_read("CH0_RELEASE", value);
    command("ABORT0");
    wait_job(job.tag, 200_000, record);
    check_equal(record.status, put("DONE_STATUS.ABORTED", 1), "record of the held job");

    // The sequencer takes the release a few cycles after the APB access, and
    // the counter shows it two cycles later still. STATUS can already read
    // HELD by then, so the counter is read only once the job has ended.
    hit = meet_hit("release");
    check_equal(value, written - raw_floor < 32'h8000_0000 ? written : raw_floor, $sformatf(
                "CH0_RELEASE after 0x%08h written at entry %0d, raw pass floor 0x%08h",
                written, hit, raw_floor));
    $display("%s: try %0d, delay %0d, CH0_RELEASE at entry %0d, %0d cycles from the raw pass end",
             test_name, tries, delay, hit, meet_offset("release"));
    clear_irq("HOLD");
    if (hit == 2) void'(wanted.pop_front());
    delay = next_delay(delay, "release", 2);
    p0 = value;
    tries++;
  end
  check(wanted.size() == 0, $sformatf("%0d of the aimed CH0_RELEASE writes missed the raw pass end",
                                      wanted.size()));
endtask

// Requests aimed at the end of a channel 0 job: SUBMIT with the queue full,
// SUBMIT into the last free slot, and ABORT0
task test_job_end();
  string tables[3] = '{"submit_full", "submit_last_free", "abort"};
  int delay;
  int tries;
  int which;
  tb_job job;
  tb_job filler;
  tb_record_t record;
  logic [31:0] p0;
  logic [31:0] result;
  logic [31:0] status;
  longint base_out;
  longint out_beats;
  int slot;
  int filler_slot;
  int hit;
  int fillers;
  int records;
  int next;
  longint start;
  bit ok;

  set_watchdog(14_000_000);
  meet_channels();
  p0 = 32'h200;
  delay = 0;
  tries = 0;
  which = 0;
  while (which < 3 && tries < 10) begin
    job = meet_job(16'h0300 + tries, p0);
    meet_stream(0, Build == 0 ? p0 + 255 : (p0 + 255) | 3);
    out_beats = beats(longint'(job.valid_cells()) * job.out_stride);
    base_out = write_beats_done[3];
    submit_expect(job, 0, slot);

    // Jobs that wait for segments that never come
    fillers = which == 1 ? 6 : 7;
    for (int i = 0; i < fillers; i++) begin
      filler = meet_job(16'h0400 + i, 32'h0010_0000 + 256 * i);
      filler.channel = which == 2 && i == 0 ? 0 : 1;
      filler.work_base += 40'h0800_0000 * (i + 1);
      submit_expect(filler, 0, filler_slot);
    end
    filler = meet_job(16'h0480, 32'h0020_0000);
    filler.channel = 1;
    stage_job(filler);

    meet_mark(tables[which]);
    wait_writes(3, base_out + out_beats, -1, 0, 2_000_000, ok);
    repeat (delay) @(negedge clk);
    command(which == 2 ? "ABORT0" : "SUBMIT");
    wait_cycles(8);
    hit = meet_hit(tables[which]);
    if (which != 2) begin
      reg_read("SUBMIT_RESULT", result);
      if (hit >= 2 || which == 1)
        check(get("SUBMIT_RESULT.OK", result) == 1 && (which == 1 ||
              get("SUBMIT_RESULT.SLOT", result) == slot), $sformatf(
              "%s at entry %0d: SUBMIT_RESULT 0x%08h, ended job in slot %0d", tables[which], hit,
              result, slot));
      else
        check(get("SUBMIT_RESULT.OK", result) == 1 || get("SUBMIT_RESULT.REASON", result) == 1,
              $sformatf("%s before the end: SUBMIT_RESULT 0x%08h", tables[which], result));
    end

    // The ended job's record shows a normal end. ABORT0 also removes the
    // queued channel 0 job, and the order of those two records is free.
    records = which == 2 ? 2 : 1;
    start = cycle;
    do begin
      wait_cycles(64);
      reg_read("STATUS", status);
    end while (get("STATUS.DONE_COUNT", status) < records && cycle - start < 1_000_000);
    for (int i = 0; i < records; i++) begin
      pop_record(record);
      if (record.tag == job.tag) begin
        if (which != 2 || hit >= 2)
          check_equal(record.status, 0, $sformatf("record of the job ended at %s", tables[which]));
        else
          check(record.status == 0 || record.status == put("DONE_STATUS.ABORTED", 1), $sformatf(
                "record 0x%08h of the job aborted before its end", record.status));
      end else begin
        check(which == 2 && record.valid && record.tag == 16'h0400 && record.status == put(
              "DONE_STATUS.ABORTED", 1), $sformatf(
              "record of tag 0x%0h, status 0x%08h, after %s", record.tag, record.status,
              tables[which]));
      end
    end
    if (which == 2) begin
      reg_read("STATUS", status);
      check_equal(get("STATUS.QUEUE_COUNT", status), 6, "QUEUE_COUNT after ABORT0 at the end");
    end
    hit = meet_hit(tables[which]);
    $display("%s: try %0d, %s, delay %0d, request at entry %0d, %0d cycles from the job end",
             test_name, tries, tables[which], delay, hit, meet_offset(tables[which]));
    next = next_delay(delay, tables[which], 2);

    // Clear the queue
    command("ABORT1");
    command("ABORT0");
    wait_cycles(2000);
    reg_read("STATUS", status);
    check_equal(get("STATUS.QUEUE_COUNT", status), 0, "QUEUE_COUNT after clearing");
    records = get("STATUS.DONE_COUNT", status);
    for (int i = 0; i < records; i++) begin
      pop_record(record);
      check_equal(record.status, put("DONE_STATUS.ABORTED", 1), $sformatf(
                  "record of filler tag 0x%0h", record.tag));
    end
    reg_write("IRQ_STATUS", 32'hFFFF_FFFF);

    delay = next;
    if (hit == 2) which++;
    p0 = p0 + job.pulses() - job.aperture;
    tries++;
  end
  check(which == 3, $sformatf("requests aimed at job ends missed from %s on",
                              tables[which % 3]));
endtask

// RD build: ingest bursts of both channels meet corner-turn bursts while
// reads of the channel 0 job get SLVERR. AW is held from the first erroring
// read until its response, so both kinds of burst wait when it arrives.
// Channel 1 ingest feeds a model job that runs next, channel 0 ingest goes
// on into its ring after the segment.
task test_write_meet();
  tb_job plain;
  tb_job modelled;
  tb_record_t record;
  logic [31:0] status;
  longint start;
  int meets;
  int meets_error;
  int holds;
  int plain_slot;
  int model_slot;
  int pulses;
  bit ok;

  set_watchdog(12_000_000);
  corner_jobs(61, plain, modelled, plain_slot, model_slot, 32'h0000_0200, 32'h0000_3000);
  tb_ingest_init(0, 8, 10, RING0, STATUS0, 64, 16);
  tb_ingest_release(0, plain.p0);
  for (int i = 0; i < plain.pulses(); i++) stats_pulse(0, plain.p0 + i, 256, 2);
  mem.aw_stall_pct = 97;

  // Pass B of the plain job, with both channels streaming
  start = cycle;
  do begin
    reg_read("STATUS", status);
    wait_cycles(32);
  end while (!(get("STATUS.PASS", status) == 4 && get("STATUS.SLOT", status) == plain_slot) &&
             cycle - start < 4_000_000);
  pulses = 0;
  for (int i = 0; i < 400; i++) stats_pulse(0, plain.p0 + plain.pulses() + i, 256);
  for (int i = 0; i < 64; i++)
    digitizer1.send(make_pulse(1, modelled.p0 + modelled.pulses() + i, modelled.range_cells()));
  wait_cycles(3000);
  meets = dut.u_axi.u_axi_chk.ingest_meets_pass;
  meets_error = dut.u_axi.u_axi_chk.ingest_meets_pass_read_error;
  holds = mem.aw_holds_ended_by_error;
  mem.aw_hold_on_read_error = 1;
  mem.add_error(plain.work_base, plain.work_base + 40'h7F_FFFF, 1, 0);
  wait_job(plain.tag, 2_000_000, record);
  mem.clear_errors();
  mem.aw_hold_on_read_error = 0;
  mem.aw_stall_pct = 10;
  check(mem.aw_holds_ended_by_error != holds, "AW hold did not end on a read error response");
  check_equal(get("DONE_STATUS.READ_ERR", record.status), 1, "READ_ERR of the plain job");
  check_equal(get("DONE_STATUS.ERR_RESP", record.status), 2, "ERR_RESP of the plain job");
  check_equal(get("DONE_STATUS.ABORTED", record.status), 0, "ABORTED of the plain job");
  $display("%s: %0d cycles with ingest and pass bursts waiting, %0d of them with a read error",
           test_name, int'(dut.u_axi.u_axi_chk.ingest_meets_pass) - meets,
           int'(dut.u_axi.u_axi_chk.ingest_meets_pass_read_error) - meets_error);
  check(dut.u_axi.u_axi_chk.ingest_meets_pass_read_error != meets_error,
        "no cycle with ingest and pass bursts waiting and a read error on R");
  check_equal(dut.u_axi.u_axi_chk.pass_taken_over_ingest, 0,
              "pass bursts taken while an ingest burst waited");

  // The model job of channel 1 and the ingest of channel 0
  reg_write("CTRL", put("CTRL.STEP", 1));
  model_run(model_slot, modelled.tag, 6_000_000, "channel 1 job after the read errors");
  stats_settle(0);
  stats_compare(0, "channel 0 ingest beside the read errors");
  wait_ingest(1, modelled.p0 + modelled.pulses() + 63, 400_000, ok);
endtask
