// Register map of the interface specification against the software header and the APB port

typedef enum int {
  RegRo,
  RegRw,
  RegWo,
  RegW1c
} tb_access_t;

typedef struct {
  string name;
  int address;
  logic [31:0] reset_value;
  tb_access_t access;
  logic [31:0] writable;
} tb_map_row_t;

typedef struct {
  string name;
  int lsb;
  int width;
} tb_map_field_t;

typedef struct {
  string name;
  int value;
} tb_map_constant_t;

// Registers as the interface specification lists them. A writable mask of 0
// on a read-write register means the specification gives no field widths.
function void regmap_rows(ref tb_map_row_t rows[$]);
  string channel_names[8] = '{
      "CTRL", "CFG", "RING_BASE_LO", "RING_BASE_HI", "STATUS_BASE_LO", "STATUS_BASE_HI",
      "GAP_LIMIT", "DUP_WINDOW"
  };
  logic [31:0] channel_writable[8] = '{
      32'h1, 32'h1F0F, 32'hFFFF_FFC0, 32'hFF, 32'hFFFF_FFC0, 32'hFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };
  logic [31:0] channel_reset[8] = '{0, 0, 0, 0, 0, 0, 64, 16};
  string stat_names[21] = '{
      "PULSES_LO", "PULSES_HI", "SAMPLES_LO", "SAMPLES_HI", "GAP_EVENTS", "GAP_PULSES",
      "GAP_FIRST", "DUPLICATES", "RESYNCS", "SHORT", "LONG", "OVERFLOWS", "WRITE_ERRORS",
      "LAST_COUNT", "LAST_VALID", "SUM_I_LO", "SUM_I_HI", "SUM_Q_LO", "SUM_Q_HI", "POWER_LO",
      "POWER_HI"
  };
  int stat_offsets[21] = '{
      'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h28, 'h2C, 'h30, 'h34, 'h38,
      'h40, 'h44, 'h48, 'h4C, 'h50, 'h54
  };
  string job_names[20] = '{
      "JOB_CTRL", "JOB_SIZE", "JOB_CHIRP_LEN", "JOB_APERTURE", "JOB_AZ_START", "JOB_P0",
      "JOB_WORK_BASE_LO", "JOB_WORK_BASE_HI", "JOB_OUT_BASE_LO", "JOB_OUT_BASE_HI",
      "JOB_OUT_STRIDE", "JOB_RTABLE_BASE_LO", "JOB_RTABLE_BASE_HI", "JOB_ATABLE_BASE_LO",
      "JOB_ATABLE_BASE_HI", "JOB_DCE_BASE_LO", "JOB_DCE_BASE_HI", "JOB_OUT_SCALE",
      "JOB_AUX_BASE_LO", "JOB_AUX_BASE_HI"
  };
  logic [31:0] job_writable[20] = '{
      32'h773F_FFFF, 32'hFF, 32'h7FFF, 32'h7FFF, 32'h3FFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFF,
      32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFF,
      32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFF
  };

  rows = '{
      '{"ID", 'h000, 32'h4C49_5046, RegRo, 0},
      '{"VERSION", 'h004, 32'h0001_0000, RegRo, 0},
      '{"BUILD", 'h008, 32'(Build) | 32'h0000_0E00, RegRo, 0},
      '{"CTRL", 'h00C, 0, RegRw, 32'h3},
      '{"CMD", 'h010, 0, RegWo, 0},
      '{"STATUS", 'h014, 32'h1, RegRo, 0},
      '{"SUBMIT_RESULT", 'h018, 0, RegRo, 0},
      '{"UPDATE_SLOT", 'h01C, 0, RegRw, 32'h7},
      '{"UPDATE_RESULT", 'h020, 0, RegRo, 0},
      '{"IRQ_STATUS", 'h024, 0, RegW1c, 0},
      '{"IRQ_ENABLE", 'h028, 0, RegRw, 32'h3FF7},
      '{"CH0_RELEASE", 'h030, 0, RegRw, 0},
      '{"CH1_RELEASE", 'h034, 0, RegRw, 0},
      '{"DONE_TAG", 'h080, 0, RegRo, 0},
      '{"DONE_STATUS", 'h084, 0, RegRo, 0},
      '{"DONE_ERR_ADDR_LO", 'h088, 0, RegRo, 0},
      '{"DONE_ERR_ADDR_HI", 'h08C, 0, RegRo, 0},
      '{"DONE_SLOT_BAD", 'h090, 0, RegRo, 0},
      '{"DONE_NONFINITE", 'h094, 0, RegRo, 0},
      '{"DONE_POP", 'h098, 0, RegWo, 0}
  };
  for (int channel = 0; channel < 2; channel++) begin
    foreach (channel_names[i])
      rows.push_back('{$sformatf("CH%0d_%s", channel, channel_names[i]),
                       'h040 + 'h20 * channel + 4 * i, channel_reset[i], RegRw,
                       channel_writable[i]});
    foreach (stat_names[i])
      rows.push_back('{$sformatf("CH%0d_%s", channel, stat_names[i]),
                       'h200 + 'h80 * channel + stat_offsets[i], 0, RegRo, 0});
  end
  foreach (job_names[i]) rows.push_back('{job_names[i], 'h100 + 4 * i, 0, RegRw, job_writable[i]});
  for (int i = 0; i < 32; i++)
    rows.push_back('{$sformatf("JOB_GEO%0d", i), 'h180 + 4 * i, 0, RegRw, 32'hFFFF_FFFF});
endfunction

// Fields of the interface tables, under the names the testbench maps to the header
function void regmap_fields(ref tb_map_field_t fields[$]);
  string irq_names[13] = '{
      "JOB_DONE", "JOB_ERROR", "HOLD", "OVERFLOW0", "OVERFLOW1", "RESYNC0", "RESYNC1", "GAP0",
      "GAP1", "WRERR0", "WRERR1", "QUIESCED", "CFG_REJECT"
  };
  int irq_bits[13] = '{0, 1, 2, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13};
  fields = '{
      '{"BUILD.BUILD", 0, 1},
      '{"BUILD.LOG2_N", 8, 4},
      '{"CTRL.QUIESCE", 0, 1},
      '{"CTRL.STEP", 1, 1},
      '{"CMD.SUBMIT", 0, 1},
      '{"CMD.UPDATE", 1, 1},
      '{"CMD.RESUME", 2, 1},
      '{"CMD.ABORT0", 4, 1},
      '{"CMD.ABORT1", 5, 1},
      '{"STATUS.IDLE", 0, 1},
      '{"STATUS.ACTIVE", 1, 1},
      '{"STATUS.HELD", 2, 1},
      '{"STATUS.QUIESCED", 3, 1},
      '{"STATUS.QUEUE_COUNT", 4, 4},
      '{"STATUS.PASS", 8, 4},
      '{"STATUS.SLOT", 12, 3},
      '{"STATUS.DONE_COUNT", 16, 5},
      '{"SUBMIT_RESULT.DONE", 0, 1},
      '{"SUBMIT_RESULT.OK", 1, 1},
      '{"SUBMIT_RESULT.REASON", 4, 4},
      '{"SUBMIT_RESULT.SLOT", 8, 3},
      '{"UPDATE_SLOT.SLOT", 0, 3},
      '{"UPDATE_RESULT.DONE", 0, 1},
      '{"UPDATE_RESULT.OK", 1, 1},
      '{"UPDATE_RESULT.REASON", 4, 4},
      '{"CHn_CTRL.ENABLE", 0, 1},
      '{"CHn_CFG.LOG2_NR", 0, 4},
      '{"CHn_CFG.LOG2_SLOTS", 8, 5},
      '{"CHn_BASE_LO.ADDRESS", 6, 26},
      '{"CHn_BASE_HI.ADDRESS", 0, 8},
      '{"CHn_LAST_VALID.VALID", 0, 1},
      '{"DONE_TAG.TAG", 0, 16},
      '{"DONE_TAG.SLOT", 16, 3},
      '{"DONE_TAG.CHANNEL", 20, 1},
      '{"DONE_TAG.VALID", 31, 1},
      '{"DONE_STATUS.ABORTED", 0, 1},
      '{"DONE_STATUS.READ_ERR", 1, 1},
      '{"DONE_STATUS.WRITE_ERR", 2, 1},
      '{"DONE_STATUS.SLOT_BAD", 3, 1},
      '{"DONE_STATUS.SHIFT_SAT", 4, 1},
      '{"DONE_STATUS.NONFINITE", 5, 1},
      '{"DONE_STATUS.ERR_RESP", 6, 2},
      '{"DONE_STATUS.OUT_SAT", 8, 1},
      '{"DONE_ERR_ADDR_HI.ADDRESS", 0, 8},
      '{"JOB_CTRL.TAG", 0, 16},
      '{"JOB_CTRL.CHANNEL", 16, 1},
      '{"JOB_CTRL.MODE", 17, 1},
      '{"JOB_CTRL.REPLICA", 18, 1},
      '{"JOB_CTRL.HOLD", 19, 1},
      '{"JOB_CTRL.FORMAT", 20, 2},
      '{"JOB_CTRL.LOOKS_RG", 24, 3},
      '{"JOB_CTRL.LOOKS_AZ", 28, 3},
      '{"JOB_SIZE.LOG2_NR", 0, 4},
      '{"JOB_SIZE.LOG2_NP", 4, 4},
      '{"JOB_CHIRP_LEN.N_C", 0, 15},
      '{"JOB_APERTURE.L_SA", 0, 15},
      '{"JOB_AZ_START.AZ_START", 0, 14},
      '{"JOB_BASE_HI.ADDRESS", 0, 8}
  };
  foreach (irq_names[i]) fields.push_back('{{"IRQ_STATUS.", irq_names[i]}, irq_bits[i], 1});
endfunction

// Values the interface specification gives, under their header names
function void regmap_constants(ref tb_map_constant_t constants[$]);
  constants = '{
      '{"ID_VALUE", 32'h4C49_5046},
      '{"VERSION_VALUE", 32'h0001_0000},
      '{"BUILD_RD", 0},
      '{"BUILD_CS", 1},
      '{"CH_CFG_LOG2_SLOTS_MAX", 20},
      '{"CH_GAP_LIMIT_RESET", 64},
      '{"CH_DUP_WINDOW_RESET", 16},
      '{"IRQ_ALL_MASK", 32'h3FF7},
      '{"JOB_GEO_COUNT", 32},
      '{"PASS_NONE", 0},
      '{"PASS_R", 1},
      '{"PASS_A", 2},
      '{"PASS_W", 3},
      '{"PASS_B", 4},
      '{"PASS_C", 5},
      '{"PASS_D", 6},
      '{"PASS_T", 7},
      '{"PASS_S1", 8},
      '{"PASS_S2", 9},
      '{"PASS_S3", 10},
      '{"RSN_OK", 0},
      '{"RSN_QUEUE_FULL", 1},
      '{"RSN_BAD_SIZE", 2},
      '{"RSN_BAD_CHIRP", 3},
      '{"RSN_BAD_APERTURE", 4},
      '{"RSN_BAD_ALIGN", 5},
      '{"RSN_BAD_LOOKS", 6},
      '{"RSN_MODE_ABSENT", 7},
      '{"RSN_RELEASED", 8},
      '{"RSN_NR_MISMATCH", 9},
      '{"RSN_BAD_TRIM", 10},
      '{"RSN_BAD_FORMAT", 11},
      '{"RSN_NO_JOB", 12},
      '{"RSN_RECORD_FULL", 13},
      '{"MODE_RD", 0},
      '{"MODE_CS", 1},
      '{"FORMAT_SLC", 0},
      '{"FORMAT_POWER_FP32", 1},
      '{"FORMAT_POWER_U16", 2},
      '{"ERR_RESP_SLVERR", 2},
      '{"ERR_RESP_DECERR", 3},
      '{"JOB_GEO_DC_AMBIG_MASK", 'hFF},
      '{"SLOT_ZERO_FILLED_MASK", 1},
      '{"SLOT_PADDED_MASK", 2},
      '{"SLOT_TRUNCATED_MASK", 4},
      '{"SLOT_WRITE_ERROR_MASK", 8},
      '{"SLOT_ZERO_FILLED_SHIFT", 0},
      '{"SLOT_PADDED_SHIFT", 1},
      '{"SLOT_TRUNCATED_SHIFT", 2},
      '{"SLOT_WRITE_ERROR_SHIFT", 3},
      '{"REG_CH_RELEASE(0)", 'h030},
      '{"REG_CH_RELEASE(1)", 'h034},
      '{"REG_CH0_CTRL", 'h040},
      '{"REG_CH0_CFG", 'h044},
      '{"REG_CH0_RING_BASE_LO", 'h048},
      '{"REG_CH0_RING_BASE_HI", 'h04C},
      '{"REG_CH0_STATUS_BASE_LO", 'h050},
      '{"REG_CH0_STATUS_BASE_HI", 'h054},
      '{"REG_CH0_GAP_LIMIT", 'h058},
      '{"REG_CH0_DUP_WINDOW", 'h05C},
      '{"REG_CH1_CTRL", 'h060},
      '{"REG_CH1_CFG", 'h064},
      '{"REG_CH1_RING_BASE_LO", 'h068},
      '{"REG_CH1_RING_BASE_HI", 'h06C},
      '{"REG_CH1_STATUS_BASE_LO", 'h070},
      '{"REG_CH1_STATUS_BASE_HI", 'h074},
      '{"REG_CH1_GAP_LIMIT", 'h078},
      '{"REG_CH1_DUP_WINDOW", 'h07C},
      '{"REG_CH0_RELEASE", 'h030},
      '{"REG_CH1_RELEASE", 'h034}
  };
endfunction

// Header constant that holds a register's reset value, if the header has one
function automatic string header_reset_name(string name);
  case (name)
    "ID": return "ID_VALUE";
    "VERSION": return "VERSION_VALUE";
    "CH0_GAP_LIMIT", "CH1_GAP_LIMIT": return "CH_GAP_LIMIT_RESET";
    "CH0_DUP_WINDOW", "CH1_DUP_WINDOW": return "CH_DUP_WINDOW_RESET";
    default: return "";
  endcase
endfunction

// Reset value of a register as the header gives it, from a reset constant or,
// for BUILD and STATUS, from the header's field positions and values. Returns
// 0 when the header says nothing about the register's reset value.
function automatic bit header_reset(string name, output logic [31:0] value);
  int constant;
  value = 0;
  if (header_reset_name(name) != "") begin
    if (tb_reg_constant(header_reset_name(name), constant) != 0) begin
      check(0, $sformatf("register header has no reset value of %s", name));
      return 0;
    end
    value = constant;
    return 1;
  end
  case (name)
    // The build's own code in BUILD.BUILD and the default LOG2_N of 14
    "BUILD": begin
      if (tb_reg_constant(Build ? "BUILD_CS" : "BUILD_RD", constant) != 0) begin
        check(0, "register header has no LIP_BUILD_RD or LIP_BUILD_CS");
        return 0;
      end
      value = put("BUILD.BUILD", constant) | put("BUILD.LOG2_N", 14);
      return 1;
    end
    // Nothing outstanding on the memory port, nothing else set
    "STATUS": begin
      value = put("STATUS.IDLE", 1);
      return 1;
    end
    default: return 0;
  endcase
endfunction

task test_regmap();
  tb_map_row_t rows[$];
  tb_map_field_t fields[$];
  tb_map_constant_t constants[$];
  logic [31:0] value;
  logic [31:0] pattern;
  logic [31:0] unused;
  int address;
  int lsb;
  int width;
  bit error;

  reset_all(8);
  regmap_rows(rows);
  regmap_fields(fields);
  regmap_constants(constants);

  // Header against the specification
  foreach (rows[i]) begin
    if (tb_reg_lookup(rows[i].name, address, lsb, width) != 0) begin
      check(0, $sformatf("register header has no %s", rows[i].name));
      continue;
    end
    check_equal(address, rows[i].address, {"header address of ", rows[i].name});
  end
  foreach (fields[i]) begin
    if (tb_reg_lookup(fields[i].name, address, lsb, width) != 0) begin
      check(0, $sformatf("register header has no field %s", fields[i].name));
      continue;
    end
    check(lsb == fields[i].lsb && width == fields[i].width, $sformatf(
          "header field %s at bit %0d, %0d wide, specified at bit %0d, %0d wide", fields[i].name,
          lsb, width, fields[i].lsb, fields[i].width));

    // The whole mask, so that stray bits above the field show too
    begin
      int mask;
      logic [31:0] specified;
      specified = (fields[i].width >= 32 ? 32'hFFFF_FFFF : (32'd1 << fields[i].width) - 1)
          << fields[i].lsb;
      if (tb_reg_mask(fields[i].name, mask) != 0)
        check(0, $sformatf("register header has no mask of %s", fields[i].name));
      else
        check_equal(unsigned'(mask), specified, {"header mask of ", fields[i].name});
    end

    // The header's SHIFT, where it has one, against the specified bit
    if (tb_reg_shift(fields[i].name, lsb) == 0)
      check(lsb == fields[i].lsb, $sformatf("header SHIFT of %s is %0d, specified bit %0d",
                                            fields[i].name, lsb, fields[i].lsb));
  end
  foreach (constants[i]) begin
    int seen;
    if (tb_reg_constant(constants[i].name, seen) != 0) begin
      check(0, $sformatf("register header has no LIP_%s", constants[i].name));
      continue;
    end
    check_equal(seen, constants[i].value, {"header LIP_", constants[i].name});
  end

  // Reset values that the header gives against the specification
  foreach (rows[i]) begin
    logic [31:0] header_value;
    if (header_reset(rows[i].name, header_value))
      check_equal(header_value, rows[i].reset_value, {"header reset value of ", rows[i].name});
  end

  // Every register at its header address: reset value, no error
  foreach (rows[i]) begin
    logic [31:0] header_value;
    address = reg_addr(rows[i].name);
    apb.transfer(0, 16'(address), 32'h0, 4'h0, value, error);
    check(!error, $sformatf("pslverr on reading %s", rows[i].name));
    if (rows[i].access != RegWo) check_equal(value, rows[i].reset_value, {rows[i].name, " reset"});
    else check_equal(value, 0, {rows[i].name, " reads as 0"});
    if (header_reset(rows[i].name, header_value))
      check_equal(value, header_value, {rows[i].name, " reset against the header"});
  end

  // The whole address space: the listed registers and nothing else. Every
  // word address up to 0x3FC and a few beyond, and the unaligned addresses
  // inside every register, complete with pslverr and read 0 unless listed.
  begin
    bit listed[int];
    int addresses[$];
    foreach (rows[i]) begin
      check(!listed.exists(rows[i].address), $sformatf(
            "two registers at 0x%03h in the specification table", rows[i].address));
      listed[rows[i].address] = 1;
    end
    for (int a = 0; a < 'h400; a += 4) addresses.push_back(a);
    addresses.push_back('h400);
    addresses.push_back('h0800);
    addresses.push_back('h1000);
    addresses.push_back('h8000);
    addresses.push_back('hFFFC);
    foreach (rows[i])
      for (int b = 1; b < 4; b++) addresses.push_back(rows[i].address + b);
    foreach (addresses[i]) begin
      apb.transfer(0, 16'(addresses[i]), 32'h0, 4'h0, value, error);
      if (listed.exists(addresses[i])) begin
        check(!error, $sformatf("pslverr on reading listed 0x%04h", addresses[i]));
      end else begin
        check(error, $sformatf("read of unlisted 0x%04h without pslverr", addresses[i]));
        check_equal(value, 0, $sformatf("read of unlisted 0x%04h", addresses[i]));
      end
    end
  end

  // Read-only registers ignore writes
  foreach (rows[i]) begin
    if (rows[i].access != RegRo) continue;
    apb.transfer(1, 16'(reg_addr(rows[i].name)), 32'hFFFF_FFFF, 4'hF, unused, error);
    check(!error, $sformatf("pslverr on writing %s", rows[i].name));
    reg_read(rows[i].name, value);
    check_equal(value, rows[i].reset_value, {rows[i].name, " after a write"});
  end

  // Read-write registers keep exactly their field bits
  foreach (rows[i]) begin
    if (rows[i].access != RegRw || rows[i].writable == 0) continue;
    for (int round = 0; round < 3; round++) begin
      pattern = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : $urandom;
      if (rows[i].name == "CH0_CFG" || rows[i].name == "CH1_CFG")
        pattern = {19'h0, 5'($urandom_range(20, 2)), 4'h0, 4'($urandom_range(14, 8))};
      if (rows[i].name == "CTRL") pattern[0] = 1'b0;
      reg_write(rows[i].name, pattern);
      reg_read(rows[i].name, value);
      check_equal(value, pattern & rows[i].writable, {rows[i].name, " read back"});
    end
    reg_write(rows[i].name, rows[i].reset_value);
  end
endtask
