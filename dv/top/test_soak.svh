// Job-queue soak: many 256 x 256 jobs on both channels under SUBMIT, UPDATE,
// RESUME, ABORT, STEP and DONE_POP at random times

localparam int SoakRegions = 32;
localparam longint SoakRegionBytes = 40'h0100_0000;
localparam longint SoakJobArea = 40'h2_0000_0000;
localparam longint SoakModelArea = 40'h3_0000_0000;
localparam int SoakLog2Slots = 13;
localparam int SoakSegment = 256;
localparam int SoakWaitBound = 73;

// How a job ended, which sets its expected record
localparam int SoakClean = 0;
localparam int SoakRemoved = 1;
localparam int SoakStopped = 2;

tb_job soak_template;
logic [31:0] soak_clean_status;
int soak_azimuth[2];
logic [31:0] soak_first_p0[2];

// Accepted jobs by index, in submission order
tb_job soak_jobs[$];
int soak_slot[$];
int soak_az[$];
int soak_region[$];
bit soak_dead[$];
bit soak_stop[$];
bit soak_held_raw[$];
int soak_records[$];

// Firmware view of the queue: jobs whose record is not yet placed, and
// records whose place in the store is known
int soak_pending[$];
int soak_order[$];
int soak_order_kind[$];
int soak_outstanding;

// Segments: one per job, P0 = first P0 + 256 * segment
int soak_owner[int];
int soak_next_segment[2];
int soak_stream_segment[2];
bit soak_region_busy[SoakRegions];

// Latest STATUS poll. The state is settled when no job can end before the
// next request: no job queued, a hold, or an active job short of its last
// pass, which it must still load and run.
logic [31:0] soak_status;
int soak_queued;
int soak_done;
int soak_active;
int soak_position;
bit soak_settled;
int soak_hold_job;
int soak_hold_pass;

int soak_count[string];
bit soak_lazy;
bit soak_burst;
int soak_cap;
int soak_reason;
bit soak_stepping;
longint soak_mode_until;

function int soak_last_pass();
  return program_pass(program_length() - 1);
endfunction

function int soak_raw_pass();
  return Build == 0 ? 2 : 8;
endfunction

// Model job, its image under both AZ_START values, and one scene for both
// channels. Every job reads the same scene rows, so every clean image is
// one of the two kept by the model.
task soak_model();
  longint mismatches;
  if (Build == 0) begin
    tb_chain_variant(ShortPulse);
  end else begin
    tb_chain_mode(1);
    tb_cs_variant(1);
  end
  for (int channel = 1; channel >= 0; channel--) begin
    if (tb_chain_setup(1, 0, channel, 8, 8, SoakLog2Slots, soak_first_p0[channel],
                       channel == 0 ? RING0 : RING1, channel == 0 ? STATUS0 : STATUS1,
                       WORK + SoakModelArea, OUTPUT + SoakModelArea, TABLES + SoakModelArea,
                       seed) != 0)
      check(0, $sformatf("model setup of channel %0d failed", channel));
  end
  soak_template = Build == 0 ? chain_job(0, 8, soak_first_p0[0]) :
      cs_chain_job(0, 8, soak_first_p0[0]);

  for (int i = 0; i < program_length(); i++) begin
    mismatches = tb_chain_pass(program_pass(i), 0);
    check(mismatches == 0, $sformatf("model pass %s did not run", pass_names[program_pass(i)]));
  end
  soak_clean_status = model_status();
  check(tb_chain_keep_output(0) == 0, "model image kept");

  // The second AZ_START moves the image by eight azimuth samples
  soak_azimuth[0] = soak_template.azimuth_start;
  soak_azimuth[1] = soak_template.azimuth_start + 8;
  tb_chain_update(int'(soak_template.geo[3]), int'(soak_template.geo[4]), soak_azimuth[1]);
  mismatches = tb_chain_pass(soak_last_pass(), 0);
  check(mismatches == 0, "model output pass with the second AZ_START did not run");
  check(tb_chain_keep_output(1) == 0, "second model image kept");
  $display("%s: model job %0d x %0d, N_c %0d, L_sa %0d, AZ_START %0d and %0d, clean status 0x%0h",
           test_name, soak_template.range_cells(), soak_template.pulses(),
           soak_template.chirp_length, soak_template.aperture, soak_azimuth[0], soak_azimuth[1],
           soak_clean_status);
endtask

// A job of the model's set on its own segment and buffers
function tb_job soak_new_job(int tag, int channel, int segment, int region);
  tb_job job;
  longint offset;
  job = new();
  offset = SoakJobArea + SoakRegionBytes * region;
  job.tag = tag;
  job.channel = channel;
  job.mode = soak_template.mode;
  job.replica = soak_template.replica;
  job.hold = $urandom_range(3) == 0;
  job.log2_nr = 8;
  job.log2_np = 8;
  job.chirp_length = soak_template.chirp_length;
  job.aperture = soak_template.aperture;
  job.azimuth_start = soak_azimuth[0];
  job.p0 = soak_first_p0[channel] + SoakSegment * segment;
  job.work_base = WORK + offset;
  job.out_base = OUTPUT + offset;
  job.out_stride = soak_template.out_stride;
  job.rtable_base = soak_template.rtable_base;
  job.atable_base = soak_template.atable_base;
  job.dce_base = TABLES + offset;
  job.aux_base = WORK + 40'h1_0000_0000 + SoakRegionBytes * region;
  job.out_scale = soak_template.out_scale;
  foreach (job.geo[i]) job.geo[i] = soak_template.geo[i];
  return job;
endfunction

// Jobs ahead of the active one have ended, so their records come first
function void soak_place_ended(int position);
  int index;
  for (int i = 0; i < position; i++) begin
    index = soak_pending.pop_front();
    soak_order.push_back(index);
    soak_order_kind.push_back(soak_stop[index] ? SoakStopped : SoakClean);
  end
  soak_position = 0;
endfunction

// STATUS against the firmware's count, and the active job if settled
task soak_poll();
  int slot;
  int pass;
  bit held;
  reg_read("STATUS", soak_status);
  soak_queued = get("STATUS.QUEUE_COUNT", soak_status);
  soak_done = get("STATUS.DONE_COUNT", soak_status);
  held = get("STATUS.HELD", soak_status);
  slot = get("STATUS.SLOT", soak_status);
  pass = get("STATUS.PASS", soak_status);
  check(soak_queued + soak_done == soak_outstanding && soak_queued <= 8 && soak_done <= 16,
        $sformatf("STATUS 0x%08h: %0d jobs and %0d records, %0d accepted and not popped",
                  soak_status, soak_queued, soak_done, soak_outstanding));
  if (soak_done > soak_count["records waiting at most"])
    soak_count["records waiting at most"] = soak_done;
  soak_active = -1;
  soak_position = soak_pending.size();
  soak_settled = 0;
  if (soak_queued == 0) begin
    check(!held, $sformatf("STATUS 0x%08h: held with no job", soak_status));
    soak_settled = 1;
    return;
  end
  if (!held && (get("STATUS.ACTIVE", soak_status) == 0 || pass == soak_last_pass())) return;

  // The newest job given a slot is the one that holds it now
  for (int i = soak_pending.size() - 1; i >= 0; i--) begin
    if (soak_slot[soak_pending[i]] == slot) begin
      soak_active = soak_pending[i];
      soak_position = i;
      break;
    end
  end
  check(soak_active >= 0, $sformatf("STATUS 0x%08h: slot %0d holds no job of the firmware",
                                    soak_status, slot));
  if (soak_active < 0) return;
  check(soak_queued == soak_pending.size() - soak_position, $sformatf(
        "STATUS 0x%08h: %0d jobs queued or active, expected %0d from tag 0x%0h on", soak_status,
        soak_queued, soak_pending.size() - soak_position, soak_jobs[soak_active].tag));
  soak_settled = 1;
  if (!held) return;

  check(pass != soak_last_pass() && pass != 0, $sformatf(
        "STATUS 0x%08h: held after pass %0d", soak_status, pass));
  if (soak_active != soak_hold_job || pass != soak_hold_pass) begin
    soak_count["holds"]++;
    soak_hold_job  = soak_active;
    soak_hold_pass = pass;
    if (pass == soak_raw_pass()) soak_held_raw[soak_active] = 1;
  end
endtask

// The next live segment of a channel into its digitizer, once the ring has
// room for it behind the release point
task soak_stream(int channel);
  int segment;
  int key;
  logic [31:0] p0;
  logic [31:0] point;
  logic [31:0] distance;
  tb_pulse pulse;
  segment = soak_stream_segment[channel];
  while (segment < soak_next_segment[channel]) begin
    key = channel + 2 * segment;
    if (soak_owner.exists(key) && !soak_dead[soak_owner[key]]) break;
    segment++;
  end
  soak_stream_segment[channel] = segment;
  if (segment >= soak_next_segment[channel]) return;

  // Aborted jobs leave the floor behind, so firmware moves it up to the
  // segment, which no live job of the channel precedes
  p0 = soak_first_p0[channel] + SoakSegment * segment;
  reg_read(channel_reg(channel, "RELEASE"), point);
  distance = p0 + SoakSegment - 1 - point;
  if (distance >= (32'd1 << SoakLog2Slots) && distance < 32'h8000_0000) begin
    reg_write(channel_reg(channel, "RELEASE"), p0);
    soak_count["floor writes"]++;
    return;
  end

  for (int row = 0; row < SoakSegment; row++) begin
    pulse = make_pulse(channel, p0 + row, 256, 2);
    pulse.scene_row = row;
    if (channel == 0) digitizer0.send(pulse);
    else digitizer1.send(pulse);
  end
  soak_stream_segment[channel] = segment + 1;
  soak_count["segments"]++;
endtask

// SUBMIT of a new job, with the reason the queue rules give. With eight
// jobs queued a job may end between the STATUS read and the request cycle,
// which a second read shows, and then either side of the end is right.
task soak_submit();
  tb_job job;
  logic [31:0] result;
  logic [31:0] after;
  int channel;
  int region;
  int reason;
  int slot;
  int ended;
  int expected;
  int index;
  int allowed[$];
  bit accepted;
  bit known;
  bit legal;

  channel = $urandom_range(1);
  region = 0;
  while (soak_region_busy[region]) region++;
  job = soak_new_job(16'h5000 + soak_count["SUBMIT"], channel, soak_next_segment[channel], region);
  tb_mem_fill(job.out_base, longint'(job.valid_cells()) * job.out_stride, 32'h7FC0_5000 + job.tag);
  stage_job(job);
  soak_poll();
  known = soak_settled;
  command("SUBMIT");
  soak_count["SUBMIT"]++;
  reg_read("SUBMIT_RESULT", result);
  accepted = get("SUBMIT_RESULT.OK", result);
  reason = get("SUBMIT_RESULT.REASON", result);
  slot = get("SUBMIT_RESULT.SLOT", result);
  check(get("SUBMIT_RESULT.DONE", result) == 1 && accepted == (reason == 0), $sformatf(
        "SUBMIT of tag 0x%0h: SUBMIT_RESULT 0x%08h", job.tag, result));
  check(accepted ? last_waits >= 28 && last_waits <= SoakWaitBound : last_waits == 0, $sformatf(
        "SUBMIT of tag 0x%0h: %0d wait states on the access after it", job.tag, last_waits));

  ended = 0;
  if (!known) begin
    reg_read("STATUS", after);
    ended = get("STATUS.DONE_COUNT", after) - soak_done;
  end
  for (int k = 0; k <= ended; k++) begin
    expected = soak_queued - k >= 8 ? 1 : soak_outstanding >= 16 ? 13 : 0;
    allowed.push_back(expected);
  end
  legal = 0;
  foreach (allowed[i]) legal |= reason == allowed[i];
  check(legal, $sformatf(
        "SUBMIT of tag 0x%0h with %0d jobs and %0d records: reason %0d, expected %0d (%0d jobs ended next to it)",
        job.tag, soak_queued, soak_done, reason, allowed[0], ended));
  if (ended != 0 && reason != allowed[0]) soak_count["refusals raced"]++;
  soak_reason = reason;
  if (reason == 1) soak_count["QUEUE_FULL"]++;
  if (reason == 13) soak_count["RECORD_FULL"]++;
  if (!accepted) return;

  // The slot was free: no job from the active one on holds it
  if (known) begin
    for (int i = soak_position; i < soak_pending.size(); i++)
      check(soak_slot[soak_pending[i]] != slot, $sformatf(
            "SUBMIT of tag 0x%0h took slot %0d of tag 0x%0h", job.tag, slot,
            soak_jobs[soak_pending[i]].tag));
  end
  index = soak_jobs.size();
  soak_jobs.push_back(job);
  soak_slot.push_back(slot);
  soak_az.push_back(0);
  soak_region.push_back(region);
  soak_dead.push_back(0);
  soak_stop.push_back(0);
  soak_held_raw.push_back(0);
  soak_records.push_back(0);
  soak_pending.push_back(index);
  soak_owner[channel+2*soak_next_segment[channel]] = index;
  soak_next_segment[channel]++;
  soak_region_busy[region] = 1;
  soak_outstanding++;
  soak_count[$sformatf("jobs on channel %0d", channel)]++;
endtask

// UPDATE of a queued or held job, good or with AZ_START past N_p, or of a
// slot that holds no job. Needs a settled poll.
task soak_update();
  int targets[$];
  int free_slots[$];
  int kind;
  int target;
  int slot;
  int reason;
  int expected;
  int azimuth;
  bit ok;
  bit used[8];
  string what;

  for (int i = soak_position; i < soak_pending.size(); i++) begin
    used[soak_slot[soak_pending[i]]] = 1;
    if (i != soak_position || get("STATUS.HELD", soak_status) == 1) targets.push_back(soak_pending[i]);
  end
  for (int s = 0; s < 8; s++) if (!used[s]) free_slots.push_back(s);
  kind = $urandom_range(4);
  if (targets.size() == 0) kind = 4;
  if (kind == 4 && free_slots.size() == 0) return;

  target = -1;
  if (kind == 4) begin
    slot = free_slots[$urandom_range(free_slots.size() - 1)];
    azimuth = soak_azimuth[0];
    expected = reason_code("NO_JOB");
  end else begin
    target = targets[$urandom_range(targets.size() - 1)];
    slot = soak_slot[target];
    if (kind == 3) begin
      azimuth = 256 + $urandom_range(1000);
      expected = reason_code("BAD_TRIM");
    end else begin
      azimuth = soak_azimuth[1-soak_az[target]];
      expected = 0;
    end
  end
  what = $sformatf("UPDATE of slot %0d", slot);
  if (target >= 0) what = $sformatf("%s (tag 0x%0h)", what, soak_jobs[target].tag);
  reg_write("JOB_AZ_START", azimuth);
  update(slot, ok, reason);
  soak_count["UPDATE"]++;
  check(ok == (expected == 0) && reason == expected, $sformatf(
        "%s with AZ_START %0d: ok %0d reason %0d, expected reason %0d", what, azimuth, ok, reason,
        expected));
  check(ok ? last_waits >= 19 && last_waits <= SoakWaitBound : last_waits == 0, $sformatf(
        "UPDATE of slot %0d: %0d wait states on the access after it", slot, last_waits));
  if (expected == 0) begin
    soak_az[target] = 1 - soak_az[target];
    soak_count["UPDATE accepted"]++;
  end else if (kind == 4) begin
    soak_count["UPDATE of an empty slot"]++;
  end else begin
    soak_count["UPDATE with BAD_TRIM"]++;
  end
endtask

// ABORT of a channel from a settled poll. Queued jobs of the channel end at
// once in submission order, and an active job of the channel ends after
// them once it has stopped, which the task waits for.
task soak_abort(int channel);
  int active;
  int kept[$];
  int index;
  longint start;
  logic [31:0] status;
  string name;

  soak_place_ended(soak_position);
  active = soak_active;
  name = $sformatf("ABORT%0d", channel);
  command(name);
  soak_count[name]++;
  while (soak_pending.size() != 0) begin
    index = soak_pending.pop_front();
    if (index != active && soak_jobs[index].channel == channel) begin
      soak_order.push_back(index);
      soak_order_kind.push_back(SoakRemoved);
      soak_dead[index] = 1;
    end else begin
      kept.push_back(index);
    end
  end
  soak_pending = kept;

  // Pulses still queued for the channel belong to dead jobs only
  if (channel == 0) digitizer0.flush();
  else digitizer1.flush();
  if (active < 0 || soak_jobs[active].channel != channel) return;

  soak_stop[active] = 1;
  soak_dead[active] = 1;
  start = cycle;
  do begin
    wait_cycles(32);
    reg_read("STATUS", status);
  end while (get("STATUS.QUEUE_COUNT", status) == soak_pending.size() && cycle - start < 500_000);
  check(get("STATUS.QUEUE_COUNT", status) == soak_pending.size() - 1, $sformatf(
        "ABORT%0d of tag 0x%0h: STATUS 0x%08h after %0d cycles, %0d jobs left expected",
        channel, soak_jobs[active].tag, status, cycle - start, soak_pending.size() - 1));
endtask

// The oldest record against the job the queue rules put there
task soak_pop();
  tb_record_t record;
  int index;
  int kind;
  longint bad;
  tb_job job;

  read_record(record);
  reg_write("DONE_POP", 1);
  soak_count["DONE_POP"]++;
  soak_outstanding--;
  if (soak_order.size() != 0) begin
    index = soak_order.pop_front();
    kind  = soak_order_kind.pop_front();
  end else if (soak_pending.size() != 0) begin
    index = soak_pending.pop_front();
    kind  = soak_stop[index] ? SoakStopped : SoakClean;
  end else begin
    check(0, $sformatf("record of tag 0x%0h with no job left to end", record.tag));
    return;
  end
  job = soak_jobs[index];
  soak_records[index]++;
  soak_region_busy[soak_region[index]] = 0;
  check(record.valid && record.tag == job.tag && record.slot == soak_slot[index] &&
        record.channel == job.channel, $sformatf(
        "record %0d: valid %0d tag 0x%0h slot %0d channel %0d, expected tag 0x%0h slot %0d channel %0d",
        soak_count["DONE_POP"], record.valid, record.tag, record.slot, record.channel, job.tag,
        soak_slot[index], job.channel));
  check_equal(record.slot_bad, 0, $sformatf("DONE_SLOT_BAD of tag 0x%0h", job.tag));

  if (kind == SoakRemoved) begin
    check_equal(record.status, aborted(), $sformatf("status of tag 0x%0h, removed by ABORT", job.tag));
    soak_count["records of removed jobs"]++;
  end else if (kind == SoakStopped) begin
    // A job stopped after pass C may already carry its shift status
    check(record.status[0] && (record.status & ~(aborted() | soak_clean_status)) == 0, $sformatf(
          "status of tag 0x%0h, stopped by ABORT: 0x%08h", job.tag, record.status));
    soak_count["records of stopped jobs"]++;
  end else begin
    check_equal(record.status, soak_clean_status, $sformatf("status of clean tag 0x%0h", job.tag));
    check(!job.hold || soak_held_raw[index], $sformatf(
          "tag 0x%0h with JOB_CTRL.HOLD ended without a hold after its raw pass", job.tag));
    bad = tb_chain_compare_kept(soak_az[index], job.out_base);
    check(bad == 0, $sformatf("image of tag 0x%0h with AZ_START %0d: %0d words differ from the model",
                              job.tag, soak_azimuth[soak_az[index]], bad));
    soak_count["clean records"]++;
    soak_count["images compared"]++;
  end
endtask

// One firmware step: poll, feed the digitizers, one random request, wait
task soak_iteration(bit submitting);
  int roll;
  bit held;

  soak_poll();
  soak_stream(0);
  soak_stream(1);
  held = get("STATUS.HELD", soak_status);

  // Modes: records left unread for a while, and bursts of SUBMIT that run
  // into the full queue, else a few jobs queued at most. A lazy spell always
  // bursts, because 256 x 256 jobs wait on geometry in pass C and end too
  // slowly to fill the record store by themselves.
  if (cycle >= soak_mode_until) begin
    soak_lazy = $urandom_range(2) == 0;
    soak_burst = soak_lazy || $urandom_range(4) == 0;
    soak_cap = $urandom_range(1, 4);
    soak_mode_until = cycle + $urandom_range(30_000, 250_000);
  end

  roll = $urandom_range(999);
  if (held && roll < 400) begin
    command("RESUME");
    soak_count["RESUME"]++;
    soak_hold_job = -1;
  end else if (roll < 400) begin
    if (roll < 100 && soak_queued == 0) begin
      command("RESUME");
      soak_count["RESUME while not held"]++;
    end else if (soak_done != 0 && !soak_lazy && roll < 300) begin
      repeat ($urandom_range(1, soak_done)) soak_pop();
    end else if (soak_done == 0 && soak_settled && roll >= 390) begin
      reg_write("DONE_POP", 1);
      soak_count["DONE_POP with no record"]++;
    end
  end else if (roll < 700) begin
    soak_reason = -1;
    if (submitting && (soak_burst || soak_queued < soak_cap)) soak_submit();

    // A full queue is often cut down by an ABORT, which leaves records
    if (soak_reason == 1 && $urandom_range(2) == 0) begin
      soak_poll();
      if (soak_settled) soak_abort($urandom_range(1));
    end
  end else if (roll < 760) begin
    if (soak_settled) soak_update();
  end else if (roll < 766) begin
    if (soak_settled) soak_abort($urandom_range(1));
  end else if (roll < 774) begin
    soak_stepping = !soak_stepping;
    reg_write("CTRL", put("CTRL.STEP", soak_stepping));
    soak_count["STEP changes"]++;
  end
  wait_cycles($urandom_range(64, 2000));
endtask

task test_soak();
  longint budget;
  longint start;
  longint limit;
  bit drained;
  string goals[$] = '{
      "QUEUE_FULL",
      "RECORD_FULL",
      "UPDATE accepted",
      "UPDATE of an empty slot",
      "UPDATE with BAD_TRIM",
      "ABORT0",
      "ABORT1",
      "RESUME",
      "STEP changes",
      "holds",
      "clean records",
      "records of removed jobs",
      "records of stopped jobs"
  };

  budget = 1_500_000;
  void'($value$plusargs("soak_cycles=%d", budget));
  set_watchdog(3 * budget + 3_000_000);
  memory_timing_default();
  reset_all(8);
  soak_first_p0[0] = 32'h0001_0000;
  soak_first_p0[1] = 32'h0100_0000;
  soak_model();

  for (int channel = 0; channel < 2; channel++) begin
    channel_setup(channel, 8, SoakLog2Slots, channel == 0 ? RING0 : RING1,
                  channel == 0 ? STATUS0 : STATUS1);
    move_release(channel, soak_first_p0[channel]);
    channel_enable(channel, 1);
    if (channel == 0) digitizer0.send(make_pulse(0, soak_first_p0[0] - 2, 4));
    else digitizer1.send(make_pulse(1, soak_first_p0[1] - 2, 4));
  end
  soak_hold_job = -1;
  soak_mode_until = 0;

  // Random requests, with SUBMIT stopped for the last third so that the
  // queue runs low before the drain
  start = cycle;
  while (cycle - start < budget) soak_iteration(cycle - start < budget * 2 / 3);

  // Drain: no more holds, every job ends and every record is read
  reg_write("CTRL", 0);
  soak_stepping = 0;
  limit = cycle + 4_000_000;
  drained = 0;
  while (!drained && cycle < limit) begin
    soak_poll();
    soak_stream(0);
    soak_stream(1);
    if (get("STATUS.HELD", soak_status) == 1) begin
      command("RESUME");
      soak_count["RESUME"]++;
      soak_hold_job = -1;
    end
    repeat (soak_done) soak_pop();
    drained = soak_queued == 0 && soak_done == 0;
    if (!drained) wait_cycles(256);
  end
  check(drained, $sformatf("queue not drained: STATUS 0x%08h", soak_status));
  wait_cycles(2000);
  soak_poll();
  check_equal(soak_status & (field_mask("STATUS.QUEUE_COUNT") | field_mask("STATUS.DONE_COUNT") |
                             field_mask("STATUS.ACTIVE") | field_mask("STATUS.HELD")), 0,
              "STATUS after the drain");
  reg_read("DONE_TAG", soak_status);
  check_equal(get("DONE_TAG.VALID", soak_status), 0, "DONE_TAG.VALID after the drain");
  check(soak_pending.size() == 0 && soak_order.size() == 0 && soak_outstanding == 0, $sformatf(
        "firmware still expects %0d records", soak_pending.size() + soak_order.size()));
  foreach (soak_records[i])
    check(soak_records[i] == 1, $sformatf("tag 0x%0h has %0d records", soak_jobs[i].tag,
                                          soak_records[i]));

  // The seed must reach every kind of request and ending
  foreach (goals[i])
    check(soak_count[goals[i]] != 0, $sformatf("the run had no %s", goals[i]));

  $display("%s: %0d jobs accepted (%0d on channel 0, %0d on channel 1) in %0d SUBMIT, %0d refused with QUEUE_FULL and %0d with RECORD_FULL, %0d of them next to a job end",
           test_name, soak_jobs.size(), soak_count["jobs on channel 0"],
           soak_count["jobs on channel 1"], soak_count["SUBMIT"], soak_count["QUEUE_FULL"],
           soak_count["RECORD_FULL"], soak_count["refusals raced"]);
  $display("%s: %0d UPDATE (%0d accepted, %0d NO_JOB, %0d BAD_TRIM), %0d RESUME at a hold and %0d with none, %0d ABORT0, %0d ABORT1, %0d STEP changes, %0d DONE_POP and %0d with no record",
           test_name, soak_count["UPDATE"], soak_count["UPDATE accepted"],
           soak_count["UPDATE of an empty slot"], soak_count["UPDATE with BAD_TRIM"],
           soak_count["RESUME"], soak_count["RESUME while not held"], soak_count["ABORT0"],
           soak_count["ABORT1"], soak_count["STEP changes"], soak_count["DONE_POP"],
           soak_count["DONE_POP with no record"]);
  $display("%s: %0d records: %0d clean with %0d images compared, %0d removed from the queue, %0d stopped, %0d waiting at most; %0d holds, %0d segments streamed, %0d floor writes, %0d checks passed",
           test_name, soak_count["DONE_POP"], soak_count["clean records"],
           soak_count["images compared"], soak_count["records of removed jobs"],
           soak_count["records of stopped jobs"], soak_count["records waiting at most"],
           soak_count["holds"], soak_count["segments"], soak_count["floor writes"], passed);
endtask
