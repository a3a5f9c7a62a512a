// Firmware driver: registers by name from the software header

int register_address[string];
int field_lsb[string];
int field_width[string];

// Field names are REGISTER.FIELD, registers of either channel use CHn
function void lookup(string name);
  int address;
  int lsb;
  int width;
  if (register_address.exists(name)) return;
  if (tb_reg_lookup(name, address, lsb, width) != 0) begin
    check(0, $sformatf("register header has no %s", name));
    address = 16'hFFFC;
    lsb = 0;
    width = 32;
  end
  register_address[name] = address;
  field_lsb[name] = lsb;
  field_width[name] = width;
endfunction

function int reg_addr(string name);
  lookup(name);
  return register_address[name];
endfunction

function logic [31:0] field_mask(string name);
  lookup(name);
  return field_width[name] >= 32 ? 32'hFFFF_FFFF :
      ((32'd1 << field_width[name]) - 1) << field_lsb[name];
endfunction

function logic [31:0] get(string name, logic [31:0] value);
  lookup(name);
  return (value & field_mask(name)) >> field_lsb[name];
endfunction

function logic [31:0] put(string name, logic [31:0] value);
  lookup(name);
  return (value << field_lsb[name]) & field_mask(name);
endfunction

// Every interrupt bit
function logic [31:0] irq_all();
  string names[13] = '{
      "JOB_DONE",
      "JOB_ERROR",
      "HOLD",
      "OVERFLOW0",
      "OVERFLOW1",
      "RESYNC0",
      "RESYNC1",
      "GAP0",
      "GAP1",
      "WRERR0",
      "WRERR1",
      "QUIESCED",
      "CFG_REJECT"
  };
  logic [31:0] mask;
  mask = 0;
  foreach (names[i]) mask |= field_mask({"IRQ_STATUS.", names[i]});
  return mask;
endfunction

function string channel_reg(int channel, string name);
  return $sformatf("CH%0d_%s", channel, name);
endfunction

// Wait states of the latest access, which the access after a SUBMIT or
// UPDATE gets while the copy into the queue slot runs
longint last_waits;

task reg_write(string name, logic [31:0] value, logic [3:0] strobe = 4'hF);
  logic [31:0] unused;
  longint waits;
  bit error;
  waits = apb.wait_states;
  apb.transfer(1, 16'(reg_addr(name)), value, strobe, unused, error);
  last_waits = apb.wait_states - waits;
endtask

task reg_read(string name, output logic [31:0] value);
  longint waits;
  bit error;
  waits = apb.wait_states;
  apb.transfer(0, 16'(reg_addr(name)), 32'h0, 4'h0, value, error);
  last_waits = apb.wait_states - waits;
endtask

task command(string name);
  reg_write("CMD", put({"CMD.", name}, 1));
endtask

// A +watchdog plusarg overrides the default of a test
function void set_watchdog(longint cycles);
  if (!$test$plusargs("watchdog=")) watchdog_limit = cycles;
endfunction

task wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

// Poll a status field until it holds a value
task wait_field(string name, logic [31:0] value, longint timeout, string what, output bit ok);
  logic [31:0] word;
  string register_name;
  longint start;
  int dot;
  start = cycle;
  dot   = 0;
  foreach (name[i]) if (name[i] == ".") dot = i;
  register_name = name.substr(0, dot - 1);
  ok = 0;
  while (cycle - start < timeout) begin
    reg_read(register_name, word);
    if (get(name, word) == value) begin
      ok = 1;
      return;
    end
    wait_cycles(16);
  end
  check(0, $sformatf("%s: %s did not reach %0d in %0d cycles", what, name, value, timeout));
endtask

// Interrupt wait: irq pin, then the status bits
task wait_irq(string bit_name, longint timeout, output bit ok);
  logic [31:0] status;
  longint start;
  start = cycle;
  ok = 0;
  while (cycle - start < timeout) begin
    if (irq) begin
      reg_read("IRQ_STATUS", status);
      if (get({"IRQ_STATUS.", bit_name}, status) != 0) begin
        ok = 1;
        return;
      end
    end
    @(posedge clk);
  end
  check(0, $sformatf("no %s interrupt in %0d cycles", bit_name, timeout));
endtask

task clear_irq(string bit_name);
  reg_write("IRQ_STATUS", put({"IRQ_STATUS.", bit_name}, 1));
endtask

// Channel setup while the channel is disabled
task channel_setup(int channel, int log2_nr, int log2_slots, longint ring_base, longint status_base,
                   int gap_limit = 64, int dup_window = 16);
  reg_write(channel_reg(channel, "CTRL"), 0);
  reg_write(channel_reg(channel, "CFG"), put("CHn_CFG.LOG2_NR", log2_nr) | put(
            "CHn_CFG.LOG2_SLOTS", log2_slots));
  reg_write(channel_reg(channel, "RING_BASE_LO"), ring_base[31:0]);
  reg_write(channel_reg(channel, "RING_BASE_HI"), ring_base[63:32]);
  reg_write(channel_reg(channel, "STATUS_BASE_LO"), status_base[31:0]);
  reg_write(channel_reg(channel, "STATUS_BASE_HI"), status_base[63:32]);
  reg_write(channel_reg(channel, "GAP_LIMIT"), gap_limit);
  reg_write(channel_reg(channel, "DUP_WINDOW"), dup_window);
endtask

task channel_enable(int channel, bit enable);
  reg_write(channel_reg(channel, "CTRL"), put("CHn_CTRL.ENABLE", enable));
endtask

// Floor moves are forward only and limited to half the count space. Each
// step is read back, since the write takes a few cycles to reach ingest.
task move_release(int channel, logic [31:0] target);
  logic [31:0] point;
  logic [31:0] seen;
  reg_read(channel_reg(channel, "RELEASE"), point);
  while (point != target) begin
    if (target - point < 32'h8000_0000) point = target;
    else point = point + 32'h7000_0000;
    reg_write(channel_reg(channel, "RELEASE"), point);
    for (int i = 0; i < 8; i++) begin
      reg_read(channel_reg(channel, "RELEASE"), seen);
      if (seen == point) break;
    end
    check_equal(seen, point, $sformatf("CH%0d_RELEASE after writing it", channel));
    if (seen != point) return;
  end
endtask

// Staging bank, written in one loop to keep the task small
task stage_job(tb_job job);
  string names[$];
  logic [31:0] values[$];
  names = '{
      "JOB_CTRL",
      "JOB_SIZE",
      "JOB_CHIRP_LEN",
      "JOB_APERTURE",
      "JOB_AZ_START",
      "JOB_P0",
      "JOB_WORK_BASE_LO",
      "JOB_WORK_BASE_HI",
      "JOB_OUT_BASE_LO",
      "JOB_OUT_BASE_HI",
      "JOB_OUT_STRIDE",
      "JOB_RTABLE_BASE_LO",
      "JOB_RTABLE_BASE_HI",
      "JOB_ATABLE_BASE_LO",
      "JOB_ATABLE_BASE_HI",
      "JOB_DCE_BASE_LO",
      "JOB_DCE_BASE_HI",
      "JOB_OUT_SCALE",
      "JOB_AUX_BASE_LO",
      "JOB_AUX_BASE_HI"
  };
  values = '{
      put
      (
          "JOB_CTRL.TAG", job.tag
      ) |
      put
      (
          "JOB_CTRL.CHANNEL", job.channel
      ) |
      put
      (
          "JOB_CTRL.MODE", job.mode
      ) |
      put
      (
          "JOB_CTRL.REPLICA", job.replica
      ) |
      put
      (
          "JOB_CTRL.HOLD", job.hold
      ) |
      put
      (
          "JOB_CTRL.FORMAT", job.format
      ) |
      put
      (
          "JOB_CTRL.LOOKS_RG", job.looks_range - 1
      ) |
      put
      (
          "JOB_CTRL.LOOKS_AZ", job.looks_azimuth - 1
      ),
      put("JOB_SIZE.LOG2_NR", job.log2_nr) | put("JOB_SIZE.LOG2_NP", job.log2_np),
      job.chirp_length,
      job.aperture,
      job.azimuth_start,
      job.p0,
      job.work_base[31:0],
      job.work_base[63:32],
      job.out_base[31:0],
      job.out_base[63:32],
      job.out_stride,
      job.rtable_base[31:0],
      job.rtable_base[63:32],
      job.atable_base[31:0],
      job.atable_base[63:32],
      job.dce_base[31:0],
      job.dce_base[63:32],
      job.out_scale,
      job.aux_base[31:0],
      job.aux_base[63:32]
  };
  for (int i = 0; i < 32; i++) begin
    names.push_back($sformatf("JOB_GEO%0d", i));
    values.push_back(job.geo[i]);
  end
  foreach (names[i]) reg_write(names[i], values[i]);
endtask

// SUBMIT and its result, which is ready for the next access
task submit(tb_job job, output bit ok, output int reason, output int slot);
  logic [31:0] result;
  stage_job(job);
  command("SUBMIT");
  reg_read("SUBMIT_RESULT", result);
  check(get("SUBMIT_RESULT.DONE", result) == 1, $sformatf("SUBMIT of tag %0d not done", job.tag));
  ok = get("SUBMIT_RESULT.OK", result);
  reason = get("SUBMIT_RESULT.REASON", result);
  slot = get("SUBMIT_RESULT.SLOT", result);
endtask

task submit_expect(tb_job job, int expected_reason, output int slot);
  bit ok;
  int reason;
  submit(job, ok, reason, slot);
  check(ok == (expected_reason == 0) && reason == expected_reason, $sformatf(
        "SUBMIT of tag %0d: ok %0d reason %0d, expected reason %0d",
        job.tag,
        ok,
        reason,
        expected_reason
        ));
endtask

task update(int slot, output bit ok, output int reason);
  logic [31:0] result;
  reg_write("UPDATE_SLOT", slot);
  command("UPDATE");
  reg_read("UPDATE_RESULT", result);
  check(get("UPDATE_RESULT.DONE", result) == 1, "UPDATE not done");
  ok = get("UPDATE_RESULT.OK", result);
  reason = get("UPDATE_RESULT.REASON", result);
endtask

// Completion records. Register words go through a scalar, since Verilator
// 5.052 corrupts the heap when a task with timing writes an element of a local
// array through an output argument.
task read_record(output tb_record_t record);
  logic [31:0] word;
  reg_read("DONE_TAG", word);
  record.valid = get("DONE_TAG.VALID", word);
  record.tag = get("DONE_TAG.TAG", word);
  record.slot = get("DONE_TAG.SLOT", word);
  record.channel = get("DONE_TAG.CHANNEL", word);
  reg_read("DONE_STATUS", word);
  record.status = word;
  reg_read("DONE_ERR_ADDR_LO", word);
  record.error_address[31:0] = word;
  reg_read("DONE_ERR_ADDR_HI", word);
  record.error_address[63:32] = word;
  reg_read("DONE_SLOT_BAD", word);
  record.slot_bad = word;
  reg_read("DONE_NONFINITE", word);
  record.nonfinite = word;
endtask

task pop_record(output tb_record_t record);
  read_record(record);
  reg_write("DONE_POP", 1);
endtask

// Wait for a job to end and return its record
task wait_job(int tag, longint timeout, output tb_record_t record);
  logic [31:0] status;
  longint start;
  start = cycle;
  record.valid = 0;
  while (cycle - start < timeout) begin
    reg_read("STATUS", status);
    if (get("STATUS.DONE_COUNT", status) != 0) begin
      pop_record(record);
      check(record.tag == tag, $sformatf("record of tag %0d, expected %0d", record.tag, tag));
      return;
    end
    wait_cycles(64);
  end
  reg_read("STATUS", status);
  check(0, $sformatf(
        "job %0d did not end in %0d cycles, STATUS 0x%08h, %0d AR, %0d AW",
        tag,
        timeout,
        status,
        mem.ar_count,
        mem.aw_count
        ));
endtask

// Wait for the sequencer to hold and report the pass it finished
task wait_hold(longint timeout, output int pass, output bit ok);
  logic [31:0] status;
  longint start;
  start = cycle;
  ok = 0;
  pass = 0;
  while (cycle - start < timeout) begin
    reg_read("STATUS", status);
    if (get("STATUS.HELD", status) == 1) begin
      pass = get("STATUS.PASS", status);
      ok   = 1;
      return;
    end
    wait_cycles(64);
  end
  check(0, $sformatf("no hold within %0d cycles", timeout));
endtask

// Doppler centroid results of a job, summed over its range blocks as 64-bit
// numbers that wrap like the block's own
function void read_dce(tb_job job, output longint re, output longint im);
  longint address;
  re = 0;
  im = 0;
  for (int block = 0; block < job.range_cells() / 64; block++) begin
    address = job.dce_base + 16 * block;
    re += {tb_mem_read32(address + 4), tb_mem_read32(address)};
    im += {tb_mem_read32(address + 12), tb_mem_read32(address + 8)};
  end
endfunction

// Ingest statistics of one channel
typedef struct {
  logic [63:0] pulses;
  logic [63:0] samples;
  logic [31:0] gap_events;
  logic [31:0] gap_pulses;
  logic [31:0] gap_first;
  logic [31:0] duplicates;
  logic [31:0] resyncs;
  logic [31:0] short_pulses;
  logic [31:0] long_pulses;
  logic [31:0] overflows;
  logic [31:0] write_errors;
  logic [31:0] last_count;
  logic [31:0] last_valid;
  logic [63:0] sum_i;
  logic [63:0] sum_q;
  logic [63:0] power;
} tb_stats_t;

task read_stats(int channel, output tb_stats_t stats);
  string names[21] = '{
      "PULSES_LO",
      "PULSES_HI",
      "SAMPLES_LO",
      "SAMPLES_HI",
      "GAP_EVENTS",
      "GAP_PULSES",
      "GAP_FIRST",
      "DUPLICATES",
      "RESYNCS",
      "SHORT",
      "LONG",
      "OVERFLOWS",
      "WRITE_ERRORS",
      "LAST_COUNT",
      "LAST_VALID",
      "SUM_I_LO",
      "SUM_I_HI",
      "SUM_Q_LO",
      "SUM_Q_HI",
      "POWER_LO",
      "POWER_HI"
  };
  logic [31:0] words[21];
  logic [31:0] word;
  foreach (names[i]) begin
    reg_read(channel_reg(channel, names[i]), word);
    words[i] = word;
  end
  stats.pulses = {words[1], words[0]};
  stats.samples = {words[3], words[2]};
  stats.gap_events = words[4];
  stats.gap_pulses = words[5];
  stats.gap_first = words[6];
  stats.duplicates = words[7];
  stats.resyncs = words[8];
  stats.short_pulses = words[9];
  stats.long_pulses = words[10];
  stats.overflows = words[11];
  stats.write_errors = words[12];
  stats.last_count = words[13];
  stats.last_valid = words[14];
  stats.sum_i = {words[16], words[15]};
  stats.sum_q = {words[18], words[17]};
  stats.power = {words[20], words[19]};
endtask

// Ingest has finished a count once LAST_COUNT shows it, and its last writes then land
task wait_ingest(int channel, logic [31:0] count, longint timeout, output bit ok);
  logic [31:0] last;
  logic [31:0] valid;
  longint start;
  start = cycle;
  ok = 0;
  while (cycle - start < timeout) begin
    if (channel == 0 ? digitizer0.idle() : digitizer1.idle()) begin
      reg_read(channel_reg(channel, "LAST_VALID"), valid);
      reg_read(channel_reg(channel, "LAST_COUNT"), last);
      if (get("CHn_LAST_VALID.VALID", valid) == 1 && last == count) begin
        wait_cycles(300);
        ok = 1;
        return;
      end
    end
    wait_cycles(32);
  end
  check(0, $sformatf(
        "channel %0d did not finish count 0x%08h in %0d cycles", channel, count, timeout));
endtask

// Resets: block and memory together, or the block alone
task reset_all(int cycles = 8);
  rst_n <= 1'b0;
  mem_rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  mem_rst_n <= 1'b1;
endtask

task reset_block(int cycles = 8);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

// The cycle after rst_n rises: an APB read in setup, and every presented beat accepted
task first_cycle_access(string what);
  logic [31:0] id;
  logic [1:0] presented;
  longint waits;
  presented = tvalid;
  waits = apb.wait_states;
  fork
    reg_read("ID", id);
    begin
      @(posedge clk);
      @(posedge clk);
      check((tready & presented) == presented, $sformatf(
            "%s: stream beat not accepted in the first cycles (tvalid %b, tready %b)",
            what,
            presented,
            tready
            ));
    end
  join
  check(id == 32'h4C49_5046, $sformatf("%s: ID read in the first cycle gave 0x%08h", what, id));
  check(apb.wait_states == waits, $sformatf("%s: wait states on the first APB access", what));
endtask
