// ABORT of a first load with further jobs of the same channel queued

localparam int AbortQueueLog2Slots = 10;
localparam logic [31:0] AbortQueueFirstP0 = 32'h0002_0000;

// Load grants and processing traffic after the mark, stamped like seq_watch
longint abortq_grants[$];
longint abortq_traffic[$];
bit abortq_watching;
bit abortq_watch_started;

// Jobs that the first hold of the active job queues behind it
tb_job abortq_following;
int abortq_following_slot;
int abortq_filler_slots[3];

// Passes of the active job that the model has run
int abortq_next;

task abortq_watch();
  if (abortq_watch_started) return;
  abortq_watch_started = 1;
  fork
    forever begin
      @(negedge clk);
      if (abortq_watching) begin
        if (dut.u_seq.load_grant) abortq_grants.push_back(monitor_cycle + 1);
        if (arvalid && arready) abortq_traffic.push_back(monitor_cycle + 1);

        // Ingest writes (IDs 0 and 1) belong to no job
        if (awvalid && awready && awid > 1) abortq_traffic.push_back(monitor_cycle + 1);
      end
    end
  join_none
endtask

task abortq_mark();
  abortq_grants.delete();
  abortq_traffic.delete();
  abortq_watching = 1;
endtask

// Model set of a channel 1 job on its own segment. Every job reads the
// same scene rows, so the setup of a later job changes only P0.
task abortq_model_setup(logic [31:0] p0);
  if (Build == 0) begin
    tb_chain_variant(ShortPulse);
  end else begin
    tb_chain_mode(1);
    tb_cs_variant(1);
  end
  if (tb_chain_setup(
          1,
          0,
          1,
          8,
          8,
          AbortQueueLog2Slots,
          p0,
          RING1,
          STATUS1,
          WORK + ModelOffset,
          OUTPUT + ModelOffset,
          TABLES + ModelOffset,
          seed
      ) != 0)
    check(0, $sformatf("model setup at P0 0x%08h failed", p0));
endtask

function tb_job abortq_model_job(int tag, logic [31:0] p0);
  tb_job job;
  job = Build == 0 ? chain_job(1, 8, p0) : cs_chain_job(1, 8, p0);
  job.tag = tag;
  job.work_base = WORK + ModelOffset;
  job.out_base = OUTPUT + ModelOffset;
  return job;
endfunction

task abortq_stream(logic [31:0] p0);
  tb_pulse pulse;
  for (int row = 0; row < 256; row++) begin
    pulse = make_pulse(1, p0 + row, 256, 2);
    pulse.scene_row = row;
    digitizer1.send(pulse);
  end
endtask

// Holds of the active model job, each pass compared with the model, up to
// the hold before its last pass. At the first hold the channel 0 jobs and
// the next channel 1 job are queued behind it when fill is set. Slots go
// to class members, because Verilator 5.052 corrupts the heap when a task
// with timing writes an array element through an output argument.
task abortq_run(tb_job job, bit fill, int round);
  tb_job filler;
  int pass;
  int slot;
  bit ok;
  string what;

  what = $sformatf("channel 1 job 0x%0h", job.tag);
  while (abortq_next < program_length() - 1) begin
    wait_hold(1_000_000, pass, ok);
    if (!ok) return;
    check(pass == program_pass(abortq_next), $sformatf(
          "%s: held after pass %0d, expected %0d", what, pass, program_pass(abortq_next)));
    jobq_compare_to(abortq_next, pass, what);

    // Three channel 0 jobs, then the next channel 1 job on the next segment
    if (fill) begin
      for (int i = 0; i < 3; i++) begin
        filler = jobq_filler(16'h1600 + 16 * round + i, 0, i);
        submit_expect(filler, 0, slot);
        abortq_filler_slots[i] = slot;
      end
      abortq_following = abortq_model_job(job.tag + 1, job.p0 + 256);
      submit_expect(abortq_following, 0, slot);
      abortq_following_slot = slot;
      abortq_stream(abortq_following.p0);
      fill = 0;
    end
    if (abortq_next < program_length() - 1) command("RESUME");
  end
endtask

// One record against the job that the specification puts in its place
function void abortq_expect(tb_record_t record, int tag, int slot, int channel, logic [31:0] status,
                            string what);
  check(
      record.valid && record.tag == tag && record.slot == slot && record.channel == channel &&
        record.status == status,
      $sformatf(
      "%s: record tag 0x%0h slot %0d channel %0d status 0x%08h, expected tag 0x%0h slot %0d channel %0d status 0x%08h",
      what,
      record.tag,
      record.slot,
      record.channel,
      record.status,
      tag,
      slot,
      channel,
      status
      ));
endfunction

// A channel 1 job A runs with STEP set, and three channel 0 jobs J0, J1 and
// J2 wait behind it, followed by the next channel 1 job B. When A ends, J0
// is the oldest job and its first load is granted in cycle G. ABORT0 is
// aimed at G - 1 and G, where it removes J0 while still queued, and at
// cycles from G + 1 to G + 28, where it cancels the load of the active J0.
// The queued jobs that the same ABORT removes end in its request cycle, in
// submission order and after A, so the records read A, J0, J1, J2 in the
// first case and A, J1, J2, J0 in the second. No AR or AW follows A's last
// write until B's first pass starts, and A and B are compared with the
// model at every pass. B is the next try's A, and the last one runs alone.
task test_abort_queue();
  tb_job active;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] aborted_status;
  logic [31:0] active_status;
  longint mark;
  longint requested;
  longint offset;
  longint grant_distance;
  longint base_out;
  longint out_beats;
  longint first_traffic;
  longint pass_grant;
  int filler_tags[3];
  int wanted[$];
  int active_slot;
  int first_filler;
  int active_index;
  int grant_index;
  int pass;
  int delay;
  int tries;
  int misses;
  int records_now;
  bit known;
  bit ok;
  string what;

  set_watchdog(12_000_000);
  seq_watch();
  abortq_watch();
  memory_timing_default();
  reset_all(8);
  load_plain_tables();
  channel_setup(0, 8, 11, RING0, STATUS0);
  move_release(0, 32'h200);
  channel_setup(1, 8, AbortQueueLog2Slots, RING1, STATUS1);
  move_release(1, AbortQueueFirstP0);
  channel_enable(1, 1);
  digitizer1.send(make_pulse(1, AbortQueueFirstP0 - 2, 4));
  reg_write("CTRL", put("CTRL.STEP", 1));
  aborted_status = aborted();

  abortq_model_setup(AbortQueueFirstP0);
  active = abortq_model_job(16'h1500, AbortQueueFirstP0);
  abortq_stream(active.p0);
  submit_expect(active, 0, active_slot);

  wanted = '{-1, 0, 1, 2, 13, 27, 28};
  grant_distance = -1;

  // The first try lands inside the load in both builds, where J0's grant
  // shows G (23 cycles after the last response in RD and 4 in CS)
  delay = 29;
  tries = 0;
  misses = 0;
  abortq_next = 0;
  while (wanted.size() != 0 && tries < 14) begin
    abortq_run(active, 1, tries);
    for (int i = 0; i < 3; i++) filler_tags[i] = 16'h1600 + 16 * tries + i;

    // A's output pass runs on the same memory timing in every try, restarted
    // in the same cycle after RESUME, because the end of the pass need not
    // follow its last response. The aim starts once every response of the
    // pass has arrived, and B's segment is in the ring by then.
    wait_ingest(1, abortq_following.p0 + 255, 1_000_000, ok);
    check(ok, "segment of the next channel 1 job not written");
    base_out  = write_beats_done[3];
    out_beats = beats(longint'(active.valid_cells()) * active.out_stride);
    command("RESUME");
    @(negedge clk);
    mem.timing_restart(64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd7);
    wait_writes(3, base_out + out_beats, -1, 0, 1_000_000, ok);
    while (mem.outstanding() != 0) @(negedge clk);
    abortq_mark();
    mark = monitor_cycle + 1;
    repeat (delay) @(negedge clk);
    command("ABORT0");
    requested = request_cycle();
    reg_read("STATUS", status);
    records_now = get("STATUS.DONE_COUNT", status);
    jobq_collect(4, 200_000, "ABORT0 of a loading job with two queued behind it");

    // B's first pass, for its load grant and the traffic ahead of it
    wait_hold(1_000_000, pass, ok);
    abortq_watching = 0;
    mem.timing_release();
    check(ok && pass == program_pass(0), $sformatf(
          "B held after pass %0d, expected %0d", pass, program_pass(0)));

    // Two grants when J0 was granted, else G from an earlier try
    known = 1;
    if (abortq_grants.size() >= 2) begin
      grant_distance = abortq_grants[0] - mark;
      offset = requested - abortq_grants[0];
    end else if (grant_distance >= 0) begin
      offset = requested - (mark + grant_distance);
    end else begin
      known  = 0;
      offset = -1000;
    end
    first_traffic = abortq_traffic.size() != 0 ? abortq_traffic[0] : -1;
    $display(
        "%s: try %0d, delay %0d, ABORT0 request %0d cycles after the last response of A, %s from the load of J0",
        test_name, tries, delay, requested - mark, known ? $sformatf("%0d", offset) : "unknown");
    what = $sformatf("ABORT0 %0d cycles from the first load of J0", offset);

    // A's output pass and its status from the model
    jobq_compare_to(abortq_next, program_pass(program_length() - 1), $sformatf(
                    "channel 1 job 0x%0h", active.tag));
    active_status = model_status();

    // Records in the order the specification gives
    if (jobq_records.size() == 4) begin
      if (known && offset >= -1 && offset <= 0) begin
        check(records_now == 4, $sformatf(
              "%s: DONE_COUNT %0d right after ABORT0, expected 4", what, records_now));
        abortq_expect(jobq_records[0], active.tag, active_slot, 1, active_status, $sformatf(
                      "%s, record 0", what));
        for (int i = 0; i < 3; i++) begin
          abortq_expect(jobq_records[i+1], filler_tags[i], abortq_filler_slots[i], 0,
                        aborted_status, $sformatf("%s, record %0d", what, i + 1));
        end
      end else if (known && offset >= 1) begin
        check(records_now == 3 || records_now == 4, $sformatf(
              "%s: DONE_COUNT %0d right after ABORT0, expected 3 or 4", what, records_now));
        abortq_expect(jobq_records[0], active.tag, active_slot, 1, active_status, $sformatf(
                      "%s, record 0", what));
        abortq_expect(jobq_records[1], filler_tags[1], abortq_filler_slots[1], 0, aborted_status,
                      $sformatf("%s, record 1", what));
        abortq_expect(jobq_records[2], filler_tags[2], abortq_filler_slots[2], 0, aborted_status,
                      $sformatf("%s, record 2", what));
        abortq_expect(jobq_records[3], filler_tags[0], abortq_filler_slots[0], 0, aborted_status,
                      $sformatf("%s, record 3", what));
      end else begin
        // Early: the channel 0 jobs leave together, before or after A ends
        first_filler = jobq_records[0].tag == active.tag ? 1 : 0;
        active_index = first_filler == 1 ? 0 : 3;
        abortq_expect(jobq_records[active_index], active.tag, active_slot, 1, active_status,
                      "early ABORT0, record of A");
        for (int i = 0; i < 3; i++) begin
          abortq_expect(jobq_records[first_filler+i], filler_tags[i], abortq_filler_slots[i], 0,
                        aborted_status, $sformatf("early ABORT0, channel 0 record %0d", i));
        end
      end
    end
    foreach (jobq_records[i]) begin
      if (jobq_records[i].tag == active.tag)
        check_equal(jobq_records[i].slot_bad, tb_chain_slot_bad(), "DONE_SLOT_BAD of A");
    end

    // Nothing of J0, J1 or J2 on the memory port
    if (known && offset <= 28) begin
      grant_index = offset >= 1 ? 1 : 0;
      check(abortq_grants.size() > grant_index, $sformatf(
            "%s: %0d load grants up to the first hold of B", what, abortq_grants.size()));
      if (abortq_grants.size() > grant_index) begin
        pass_grant = abortq_grants[grant_index];
        check(first_traffic > pass_grant + 28, $sformatf(
              "%s: processing AR or AW %0d cycles after the last response of A, B's load granted after %0d",
              what,
              first_traffic - mark,
              pass_grant - mark
              ));
      end
    end
    reg_read("STATUS", status);
    check_equal(get("STATUS.QUEUE_COUNT", status), 1, "QUEUE_COUNT with B alone");

    // B becomes A, already held after its first pass
    active = abortq_following;
    active_slot = abortq_following_slot;
    abortq_model_setup(active.p0);
    abortq_next = 0;
    jobq_compare_to(abortq_next, program_pass(0), $sformatf("channel 1 job 0x%0h", active.tag));
    command("RESUME");

    misses = known && wanted[0] != offset ? misses + 1 : 0;
    foreach (wanted[i]) begin
      if (known && wanted[i] == offset) begin
        wanted.delete(i);
        break;
      end
    end
    if (misses == 3) begin
      check(0, $sformatf("ABORT0 %0d cycles from the first load of J0 missed three times", wanted[0]
            ));
      void'(wanted.pop_front());
      misses = 0;
    end
    if (wanted.size() != 0) begin
      delay = known ? int'(delay + wanted[0] - offset) : delay + 8;
      if (delay < 0 || delay > 1000) delay = 0;
    end
    reg_write("IRQ_STATUS", 32'hFFFF_FFFF);
    tries++;
  end
  check(wanted.size() == 0, $sformatf(
        "%0d aimed cycles of the first load missed, first %0d",
        wanted.size(),
        wanted.size() != 0 ? wanted[0] : 0
        ));

  // The last channel 1 job alone
  abortq_run(active, 0, tries);
  command("RESUME");
  wait_job(active.tag, 1_000_000, record);
  jobq_compare_to(abortq_next, program_pass(program_length() - 1), $sformatf(
                  "last channel 1 job 0x%0h", active.tag));
  abortq_expect(record, active.tag, active_slot, 1, model_status(), "last channel 1 job");
  check_equal(record.slot_bad, tb_chain_slot_bad(), "DONE_SLOT_BAD of the last job");
  reg_read("STATUS", status);
  check_equal(get("STATUS.QUEUE_COUNT", status) + get("STATUS.DONE_COUNT", status), 0,
              "jobs and records left at the end");
endtask
