// Register test: reset values, access types, unmapped addresses

typedef struct {
  string name;
  logic [31:0] reset_value;
  logic [31:0] writable;
} tb_reg_spec_t;

task test_regs();
  tb_reg_spec_t specs[$];
  logic [31:0] value;
  logic [31:0] pattern;
  bit ok;
  int unmapped[$];

  // Access in the first cycle after reset
  reset_all(16);
  first_cycle_access("power-on reset");

  // Read-only identification
  reg_read("ID", value);
  check_equal(value, 32'h4C49_5046, "ID");
  reg_read("VERSION", value);
  check_equal(value, 32'h0001_0000, "VERSION");
  reg_read("BUILD", value);
  check_equal(get("BUILD.BUILD", value), 0, "BUILD.BUILD");
  check_equal(get("BUILD.LOG2_N", value), 14, "BUILD.LOG2_N");
  check_equal(value, 32'h0000_0E00, "BUILD word");
  reg_write("ID", 32'h0);
  reg_write("BUILD", 32'hFFFF_FFFF);
  reg_read("ID", value);
  check_equal(value, 32'h4C49_5046, "ID after a write");
  reg_read("BUILD", value);
  check_equal(value, 32'h0000_0E00, "BUILD after a write");

  // Reset values of the read-only and status registers
  reg_read("STATUS", value);
  check_equal(value, put("STATUS.IDLE", 1), "STATUS after reset");
  begin
    string names[$] = '{
        "SUBMIT_RESULT",
        "UPDATE_RESULT",
        "IRQ_STATUS",
        "DONE_TAG",
        "DONE_STATUS",
        "DONE_ERR_ADDR_LO",
        "DONE_ERR_ADDR_HI",
        "DONE_SLOT_BAD",
        "DONE_NONFINITE",
        "CH0_RELEASE",
        "CH1_RELEASE"
    };
    foreach (names[i]) begin
      reg_read(names[i], value);
      check_equal(value, 0, {names[i], " after reset"});
    end
    check(irq == 1'b0, "irq after reset");
  end

  // Read-write registers: reset value, then every writable bit
  specs = '{
      '{"CTRL", 0, field_mask("CTRL.QUIESCE") | field_mask("CTRL.STEP")},
      '{"UPDATE_SLOT", 0, field_mask("UPDATE_SLOT.SLOT")},
      '{"IRQ_ENABLE", 0, irq_all()},
      '{"CH0_CTRL", 0, field_mask("CHn_CTRL.ENABLE")},
      '{"CH1_CTRL", 0, field_mask("CHn_CTRL.ENABLE")},
      '{"CH0_CFG", 0, field_mask("CHn_CFG.LOG2_NR") | field_mask("CHn_CFG.LOG2_SLOTS")},
      '{"CH1_CFG", 0, field_mask("CHn_CFG.LOG2_NR") | field_mask("CHn_CFG.LOG2_SLOTS")},
      '{"CH0_RING_BASE_LO", 0, field_mask("CHn_BASE_LO.ADDRESS")},
      '{"CH0_RING_BASE_HI", 0, field_mask("CHn_BASE_HI.ADDRESS")},
      '{"CH1_STATUS_BASE_LO", 0, field_mask("CHn_BASE_LO.ADDRESS")},
      '{"CH1_STATUS_BASE_HI", 0, field_mask("CHn_BASE_HI.ADDRESS")},
      '{"CH0_GAP_LIMIT", 64, 32'hFFFF_FFFF},
      '{"CH1_GAP_LIMIT", 64, 32'hFFFF_FFFF},
      '{"CH0_DUP_WINDOW", 16, 32'hFFFF_FFFF},
      '{"CH1_DUP_WINDOW", 16, 32'hFFFF_FFFF},
      '{
          "JOB_CTRL",
          0,
          field_mask
          (
              "JOB_CTRL.TAG"
          ) |
          field_mask
          (
              "JOB_CTRL.CHANNEL"
          ) |
          field_mask
          (
              "JOB_CTRL.MODE"
          ) |
          field_mask
          (
              "JOB_CTRL.REPLICA"
          ) |
          field_mask
          (
              "JOB_CTRL.HOLD"
          ) |
          field_mask
          (
              "JOB_CTRL.FORMAT"
          ) |
          field_mask
          (
              "JOB_CTRL.LOOKS_RG"
          ) |
          field_mask
          (
              "JOB_CTRL.LOOKS_AZ"
          )
      },
      '{"JOB_SIZE", 0, field_mask("JOB_SIZE.LOG2_NR") | field_mask("JOB_SIZE.LOG2_NP")},
      '{"JOB_CHIRP_LEN", 0, field_mask("JOB_CHIRP_LEN.N_C")},
      '{"JOB_APERTURE", 0, field_mask("JOB_APERTURE.L_SA")},
      '{"JOB_AZ_START", 0, field_mask("JOB_AZ_START.AZ_START")},
      '{"JOB_P0", 0, 32'hFFFF_FFFF},
      '{"JOB_WORK_BASE_LO", 0, 32'hFFFF_FFFF},
      '{"JOB_WORK_BASE_HI", 0, field_mask("JOB_BASE_HI.ADDRESS")},
      '{"JOB_OUT_STRIDE", 0, 32'hFFFF_FFFF},
      '{"JOB_DCE_BASE_HI", 0, field_mask("JOB_BASE_HI.ADDRESS")},
      '{"JOB_OUT_SCALE", 0, 32'hFFFF_FFFF},
      '{"JOB_GEO0", 0, 32'hFFFF_FFFF},
      '{"JOB_GEO15", 0, 32'hFFFF_FFFF}
  };
  foreach (specs[i]) begin
    reg_read(specs[i].name, value);
    check_equal(value, specs[i].reset_value, {specs[i].name, " reset value"});
  end
  for (int round = 0; round < 3; round++) begin
    foreach (specs[i]) begin
      // Ring geometry stays in range, since LOG2_SLOTS is limited to 20
      pattern = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : $urandom;
      if (specs[i].name == "CH0_CFG" || specs[i].name == "CH1_CFG")
        pattern = put(
            "CHn_CFG.LOG2_NR", $urandom_range(14, 8)
        ) | put(
            "CHn_CFG.LOG2_SLOTS", $urandom_range(20, 4)
        );
      if (specs[i].name == "CTRL") pattern &= ~field_mask("CTRL.QUIESCE");
      pattern &= specs[i].writable;
      reg_write(specs[i].name, pattern | ($urandom & ~specs[i].writable));
      reg_read(specs[i].name, value);
      check_equal(value, pattern, {specs[i].name, " read back"});
      if (specs[i].name == "CH0_CTRL" || specs[i].name == "CH1_CTRL") reg_write(specs[i].name, 0);
    end
  end

  // Byte strobes
  reg_write("JOB_P0", 32'h1122_3344);
  reg_write("JOB_P0", 32'hAABB_CCDD, 4'b0101);
  reg_read("JOB_P0", value);
  check_equal(value, 32'h11BB_33DD, "JOB_P0 after a strobed write");
  reg_write("JOB_GEO3", 32'h0);
  reg_write("JOB_GEO3", 32'hFFFF_FFFF, 4'b1000);
  reg_read("JOB_GEO3", value);
  check_equal(value, 32'hFF00_0000, "JOB_GEO3 after a strobed write");
  reg_write("CH0_GAP_LIMIT", 32'h0000_0040);
  reg_write("CH0_GAP_LIMIT", 32'h1234_5678, 4'b0000);
  reg_read("CH0_GAP_LIMIT", value);
  check_equal(value, 32'h0000_0040, "CH0_GAP_LIMIT after a write without strobes");

  // Configuration change of an enabled channel is refused
  channel_setup(0, 8, 6, 40'h10_0000_0000, 40'h10_8000_0000);
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.CFG_REJECT", 1));
  channel_enable(0, 1);
  reg_write("CH0_CFG", put("CHn_CFG.LOG2_NR", 10) | put("CHn_CFG.LOG2_SLOTS", 9));
  reg_read("CH0_CFG", value);
  check_equal(value, put("CHn_CFG.LOG2_NR", 8) | put("CHn_CFG.LOG2_SLOTS", 6),
              "CH0_CFG written while enabled");
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.CFG_REJECT", value), 1, "CFG_REJECT after a refused write");
  wait_cycles(2);
  check(irq == 1'b1, "irq with CFG_REJECT enabled");

  // Write one to clear
  reg_write("IRQ_STATUS", ~put("IRQ_STATUS.CFG_REJECT", 1));
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.CFG_REJECT", value), 1, "CFG_REJECT after writing zero to it");
  clear_irq("CFG_REJECT");
  reg_read("IRQ_STATUS", value);
  check_equal(value, 0, "IRQ_STATUS after W1C");
  wait_cycles(2);
  check(irq == 1'b0, "irq after W1C");
  channel_enable(0, 0);

  // QUIESCE on an idle block
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.QUIESCED", 1));
  reg_write("CTRL", put("CTRL.QUIESCE", 1));
  wait_field("STATUS.QUIESCED", 1, 1000, "QUIESCE on an idle block", ok);
  reg_read("IRQ_STATUS", value);
  check_equal(get("IRQ_STATUS.QUIESCED", value), 1, "IRQ_STATUS.QUIESCED");
  reg_write("CTRL", 0);
  clear_irq("QUIESCED");
  reg_read("STATUS", value);
  check_equal(get("STATUS.QUIESCED", value), 0, "STATUS.QUIESCED after clearing QUIESCE");

  // Commands with nothing to act on
  begin
    int reason;
    update(5, ok, reason);
    check(!ok && reason == 12, $sformatf("UPDATE of an empty slot: ok %0d reason %0d", ok, reason));
  end
  command("RESUME");
  reg_read("STATUS", value);
  check_equal(value, put("STATUS.IDLE", 1), "STATUS after RESUME while not held");
  reg_write("DONE_POP", 1);
  reg_read("DONE_TAG", value);
  check_equal(value, 0, "DONE_TAG after popping an empty list");

  // Unmapped addresses complete with pslverr, read zero and change nothing
  unmapped = '{
      16'h002C,
      16'h0038,
      16'h003C,
      16'h023C,
      16'h009C,
      16'h00FC,
      16'h0150,
      16'h017C,
      16'h025C,
      16'h0300,
      16'h1000,
      16'hFFFC,
      16'h0001,
      16'h0102
  };
  foreach (unmapped[i]) begin
    logic [31:0] data;
    bit error;
    apb.transfer(1, 16'(unmapped[i]), 32'hFFFF_FFFF, 4'hF, data, error);
    check(error, $sformatf("write to unmapped 0x%04h without pslverr", unmapped[i]));
    apb.transfer(0, 16'(unmapped[i]), 32'h0, 4'h0, data, error);
    check(error, $sformatf("read of unmapped 0x%04h without pslverr", unmapped[i]));
    check_equal(data, 0, $sformatf("read of unmapped 0x%04h", unmapped[i]));
  end
  begin
    logic [31:0] data;
    bit error;
    apb.transfer(0, 16'(reg_addr("JOB_P0")), 32'h0, 4'h0, data, error);
    check(!error, "pslverr on a mapped read");
    check_equal(data, 32'h11BB_33DD, "JOB_P0 after unmapped writes");
    apb.transfer(1, 16'(reg_addr("JOB_P0")), 32'h5, 4'hF, data, error);
    check(!error, "pslverr on a mapped write");
  end
  check(apb.wait_states == 0, $sformatf("%0d APB wait states", apb.wait_states));

  // The staging bank is cleared by reset, and the first access after it works
  reset_all(4);
  first_cycle_access("second reset");
  reg_read("JOB_P0", value);
  check_equal(value, 0, "JOB_P0 after reset");
  reg_read("CH0_GAP_LIMIT", value);
  check_equal(value, 64, "CH0_GAP_LIMIT after reset");
endtask
