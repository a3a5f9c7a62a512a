// lip_csr unit testbench
`include "dv/unit/common/tb_watchdog.svh"

module tb_csr;
  import lip_pkg::*;

  localparam int LOG2_N = 14;

  typedef enum int {
    K_CONST,
    K_RW,
    K_LIVE,
    K_WO,
    K_W1C
  } kind_t;

  typedef struct {
    string name;
    logic [15:0] addr;
    kind_t kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  import "DPI-C" function int lip_regs_count();
  import "DPI-C" function string lip_regs_name(int index);
  import "DPI-C" function int lip_regs_addr(int index);
  import "DPI-C" function int unsigned lip_regs_field(int index);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic quiesce;
  logic axi_idle = 1'b0;
  logic irq;

  lip_apb_if apb ();
  lip_job_if job ();
  lip_ingest_if ingest ();

  lip_csr #(
      .BUILD (BUILD_RD),
      .LOG2_N(LOG2_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .job(job),
      .ingest(ingest),
      .quiesce(quiesce),
      .axi_idle(axi_idle),
      .irq(irq)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  reg_t regs[$];
  int last_wait = 0;
  bit waits_allowed = 0;

  task automatic check(string what, logic [31:0] got, logic [31:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %08h, want %08h", what, got, want);
    end
  endtask

  // APB driver: setup at a falling edge, access in the next cycle, sampled
  // just previous the rising edge that completes it
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = write ? strb : 4'd0;
    @(negedge clk);
    apb.penable = 1'b1;
    #4;
    last_wait = 0;
    while (apb.pready !== 1'b1 && last_wait < 1000) begin
      @(negedge clk);
      #4;
      last_wait++;
    end
    if (last_wait != 0 && !waits_allowed) begin
      failed++;
      $display("FAIL pready low in access at %04h", addr);
    end
    rdata = apb.prdata;
    err   = apb.pslverr;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic err;
    apb_access(1'b1, addr, data, strb, unused, err);
    check($sformatf("pslverr on write %04h", addr), 32'(err), 32'd0);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, '0, 4'd0, data, err);
    check($sformatf("pslverr on read %04h", addr), 32'(err), 32'd0);
  endtask

  task automatic expect_read(string what, logic [15:0] addr, logic [31:0] want);
    logic [31:0] data;
    rd(addr, data);
    check(what, data, want);
  endtask

  // Register map written from the interface specification
  function automatic void add(string name, logic [15:0] addr, kind_t kind, logic [31:0] reset,
                              logic [31:0] mask);
    reg_t entry;
    entry.name  = name;
    entry.addr  = addr;
    entry.kind  = kind;
    entry.reset = reset;
    entry.mask  = mask;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    string stat_names[21] = '{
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
    logic [15:0] stat_offsets[21] = '{
        16'h00,
        16'h04,
        16'h08,
        16'h0C,
        16'h10,
        16'h14,
        16'h18,
        16'h1C,
        16'h20,
        16'h24,
        16'h28,
        16'h2C,
        16'h30,
        16'h34,
        16'h38,
        16'h40,
        16'h44,
        16'h48,
        16'h4C,
        16'h50,
        16'h54
    };
    add("LIP_REG_ID", 16'h000, K_CONST, 32'h4C49_5046, '0);
    add("LIP_REG_VERSION", 16'h004, K_CONST, 32'h0001_0000, '0);
    add("LIP_REG_BUILD", 16'h008, K_CONST, 32'h0000_0E00, '0);
    add("LIP_REG_CTRL", 16'h00C, K_RW, 0, 32'h3);
    add("LIP_REG_CMD", 16'h010, K_WO, 0, '0);
    add("LIP_REG_STATUS", 16'h014, K_LIVE, 0, '0);
    add("LIP_REG_SUBMIT_RESULT", 16'h018, K_LIVE, 0, '0);
    add("LIP_REG_UPDATE_SLOT", 16'h01C, K_RW, 0, 32'h7);
    add("LIP_REG_UPDATE_RESULT", 16'h020, K_LIVE, 0, '0);
    add("LIP_REG_IRQ_STATUS", 16'h024, K_W1C, 0, '0);
    add("LIP_REG_IRQ_ENABLE", 16'h028, K_RW, 0, 32'h3FF7);
    add("LIP_REG_CH0_RELEASE", 16'h030, K_LIVE, 0, '0);
    add("LIP_REG_CH1_RELEASE", 16'h034, K_LIVE, 0, '0);
    add("LIP_REG_CH_RELEASE(0)", 16'h030, K_LIVE, 0, '0);
    add("LIP_REG_CH_RELEASE(1)", 16'h034, K_LIVE, 0, '0);
    for (int ch = 0; ch < 2; ch++) begin
      logic [15:0] base;
      base = 16'h040 + 16'(ch) * 16'h20;
      add($sformatf("LIP_REG_CH%0d_CTRL", ch), base + 16'h00, K_RW, 0, 32'h1);
      add($sformatf("LIP_REG_CH%0d_CFG", ch), base + 16'h04, K_RW, 0, 32'h1F0F);
      add($sformatf("LIP_REG_CH%0d_RING_BASE_LO", ch), base + 16'h08, K_RW, 0, 32'hFFFF_FFC0);
      add($sformatf("LIP_REG_CH%0d_RING_BASE_HI", ch), base + 16'h0C, K_RW, 0, 32'hFF);
      add($sformatf("LIP_REG_CH%0d_STATUS_BASE_LO", ch), base + 16'h10, K_RW, 0, 32'hFFFF_FFC0);
      add($sformatf("LIP_REG_CH%0d_STATUS_BASE_HI", ch), base + 16'h14, K_RW, 0, 32'hFF);
      add($sformatf("LIP_REG_CH%0d_GAP_LIMIT", ch), base + 16'h18, K_RW, 64, '1);
      add($sformatf("LIP_REG_CH%0d_DUP_WINDOW", ch), base + 16'h1C, K_RW, 16, '1);
      add($sformatf("LIP_REG_CH_CTRL(%0d)", ch), base + 16'h00, K_RW, 0, 32'h1);
      add($sformatf("LIP_REG_CH_CFG(%0d)", ch), base + 16'h04, K_RW, 0, 32'h1F0F);
      add($sformatf("LIP_REG_CH_RING_BASE_LO(%0d)", ch), base + 16'h08, K_RW, 0, 32'hFFFF_FFC0);
      add($sformatf("LIP_REG_CH_RING_BASE_HI(%0d)", ch), base + 16'h0C, K_RW, 0, 32'hFF);
      add($sformatf("LIP_REG_CH_STATUS_BASE_LO(%0d)", ch), base + 16'h10, K_RW, 0, 32'hFFFF_FFC0);
      add($sformatf("LIP_REG_CH_STATUS_BASE_HI(%0d)", ch), base + 16'h14, K_RW, 0, 32'hFF);
      add($sformatf("LIP_REG_CH_GAP_LIMIT(%0d)", ch), base + 16'h18, K_RW, 64, '1);
      add($sformatf("LIP_REG_CH_DUP_WINDOW(%0d)", ch), base + 16'h1C, K_RW, 16, '1);
    end
    add("LIP_REG_DONE_TAG", 16'h080, K_LIVE, 0, '0);
    add("LIP_REG_DONE_STATUS", 16'h084, K_LIVE, 0, '0);
    add("LIP_REG_DONE_ERR_ADDR_LO", 16'h088, K_LIVE, 0, '0);
    add("LIP_REG_DONE_ERR_ADDR_HI", 16'h08C, K_LIVE, 0, '0);
    add("LIP_REG_DONE_SLOT_BAD", 16'h090, K_LIVE, 0, '0);
    add("LIP_REG_DONE_NONFINITE", 16'h094, K_LIVE, 0, '0);
    add("LIP_REG_DONE_POP", 16'h098, K_WO, 0, '0);
    add("LIP_REG_JOB_CTRL", 16'h100, K_RW, 0, 32'h773F_FFFF);
    add("LIP_REG_JOB_SIZE", 16'h104, K_RW, 0, 32'hFF);
    add("LIP_REG_JOB_CHIRP_LEN", 16'h108, K_RW, 0, 32'h7FFF);
    add("LIP_REG_JOB_APERTURE", 16'h10C, K_RW, 0, 32'h7FFF);
    add("LIP_REG_JOB_AZ_START", 16'h110, K_RW, 0, 32'h3FFF);
    add("LIP_REG_JOB_P0", 16'h114, K_RW, 0, '1);
    add("LIP_REG_JOB_WORK_BASE_LO", 16'h118, K_RW, 0, '1);
    add("LIP_REG_JOB_WORK_BASE_HI", 16'h11C, K_RW, 0, 32'hFF);
    add("LIP_REG_JOB_OUT_BASE_LO", 16'h120, K_RW, 0, '1);
    add("LIP_REG_JOB_OUT_BASE_HI", 16'h124, K_RW, 0, 32'hFF);
    add("LIP_REG_JOB_OUT_STRIDE", 16'h128, K_RW, 0, '1);
    add("LIP_REG_JOB_RTABLE_BASE_LO", 16'h12C, K_RW, 0, '1);
    add("LIP_REG_JOB_RTABLE_BASE_HI", 16'h130, K_RW, 0, 32'hFF);
    add("LIP_REG_JOB_ATABLE_BASE_LO", 16'h134, K_RW, 0, '1);
    add("LIP_REG_JOB_ATABLE_BASE_HI", 16'h138, K_RW, 0, 32'hFF);
    add("LIP_REG_JOB_DCE_BASE_LO", 16'h13C, K_RW, 0, '1);
    add("LIP_REG_JOB_DCE_BASE_HI", 16'h140, K_RW, 0, 32'hFF);
    add("LIP_REG_JOB_OUT_SCALE", 16'h144, K_RW, 0, '1);
    add("LIP_REG_JOB_AUX_BASE_LO", 16'h148, K_RW, 0, '1);
    add("LIP_REG_JOB_AUX_BASE_HI", 16'h14C, K_RW, 0, 32'hFF);
    for (int i = 0; i < 32; i++) begin
      add($sformatf("LIP_REG_JOB_GEO(%0d)", i), 16'h180 + 16'(4 * i), K_RW, 0, '1);
    end
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < 21; i++) begin
        add($sformatf("LIP_REG_STAT_%s(%0d)", stat_names[i], ch),
            16'h200 + 16'(ch) * 16'h80 + stat_offsets[i], K_LIVE, 0, '0);
      end
    end
  endfunction

  function automatic int find(string name);
    foreach (regs[i]) if (regs[i].name == name) return i;
    return -1;
  endfunction

  // Job interface stand-in: counts request pulses and returns fixed results
  int submits = 0;
  int updates = 0;
  int resumes = 0;
  int pops = 0;
  int aborts[2] = '{0, 0};
  int releases[2] = '{0, 0};
  logic [31:0] last_release[2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (job.submit) submits++;
      if (job.update) updates++;
      if (job.resume) resumes++;
      if (job.rec_pop) pops++;
      for (int ch = 0; ch < 2; ch++) begin
        if (job.abort[ch]) aborts[ch]++;
        if (job.release_wr[ch]) begin
          releases[ch]++;
          last_release[ch] = job.release_val[ch];
        end
      end
    end
  end

  task automatic stand_in_reset();
    job.submit_done = 1'b0;
    job.submit_ok = 1'b0;
    job.submit_reason = RSN_OK;
    job.submit_slot = '0;
    job.update_done = 1'b0;
    job.update_ok = 1'b0;
    job.update_reason = RSN_OK;
    job.release_pt = '0;
    job.queue_count = '0;
    job.chan_jobs = '0;
    job.active = 1'b0;
    job.active_slot = '0;
    job.active_pass = PASS_NONE;
    job.held = 1'b0;
    job.rec_valid = 1'b0;
    job.rec = '0;
    job.rec_count = '0;
    job.copy_row = '0;
    job.copy_busy = 1'b0;
    job.job_done = 1'b0;
    job.job_error = 1'b0;
    job.hold_event = 1'b0;
    ingest.stat = '0;
    ingest.evt = '0;
  endtask

  // Wide counters advance by one every cycle while counting is on
  logic counting = 1'b0;
  always @(posedge clk) begin
    if (counting) begin
      for (int ch = 0; ch < 2; ch++) begin
        ingest.stat[ch].pulses  <= ingest.stat[ch].pulses + 64'd1;
        ingest.stat[ch].samples <= ingest.stat[ch].samples + 64'd3;
        ingest.stat[ch].sum_i   <= ingest.stat[ch].sum_i - 64'd5;
        ingest.stat[ch].sum_q   <= ingest.stat[ch].sum_q + 64'd7;
        ingest.stat[ch].power   <= ingest.stat[ch].power + 64'd11;
      end
    end
  end

  // Reset and an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] data;
    logic err;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check("pready low in reset", 32'(apb.pready), 0);

    // Setup phase in the last reset cycle, access right after the edge that releases reset
    @(negedge clk);
    apb.psel   = 1'b1;
    apb.pwrite = 1'b1;
    apb.paddr  = 16'h114;
    apb.pwdata = 32'h1234_5678;
    apb.pstrb  = 4'hF;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    apb.penable = 1'b1;
    #4;
    check("pready in first cycle after reset", 32'(apb.pready), 1);
    err = apb.pslverr;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    check("first access error", 32'(err), 0);
    rd(16'h114, data);
    check("first access took effect", data, 32'h1234_5678);
    wr(16'h114, 32'h0);
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) begin
      logic [31:0] data;
      rd(regs[i].addr, data);
      check({"reset ", regs[i].name}, data, regs[i].reset);
    end
  endtask

  task automatic test_header();
    int count;
    count = lip_regs_count();
    for (int i = 0; i < count; i++) begin
      string name;
      int index;
      logic [31:0] data;
      logic err;
      name  = lip_regs_name(i);
      index = find(name);
      if (index < 0) begin
        failed++;
        $display("FAIL header name %s unknown to the testbench", name);
        continue;
      end
      check({"header address ", name}, 32'(lip_regs_addr(i)), 32'(regs[index].addr));
      apb_access(1'b0, 16'(lip_regs_addr(i)), '0, 4'd0, data, err);
      check({"header address decodes ", name}, 32'(err), 0);
    end
    check("header STATUS.QUEUE_COUNT", lip_regs_field(0), 32'h0000_00F0);
    check("header STATUS.PASS", lip_regs_field(1), 32'h0000_0F00);
    check("header STATUS.SLOT", lip_regs_field(2), 32'h0000_7000);
    check("header STATUS.DONE_COUNT", lip_regs_field(3), 32'h001F_0000);
    check("header SUBMIT_RESULT.REASON", lip_regs_field(4), 32'h0000_00F0);
    check("header SUBMIT_RESULT.SLOT", lip_regs_field(5), 32'h0000_0700);
    check("header IRQ bits", lip_regs_field(6), 32'h0000_3FF7);
    check("header CH_CFG.LOG2_SLOTS", lip_regs_field(7), 32'h0000_1F00);
    check("header DONE_TAG.CHANNEL", lip_regs_field(8), 32'h0010_0000);
    check("header DONE_STATUS.ERR_RESP", lip_regs_field(9), 32'h0000_00C0);
    check("header JOB_CTRL.FORMAT", lip_regs_field(10), 32'h0030_0000);
    check("header JOB_CTRL.LOOKS_AZ", lip_regs_field(11), 32'h7000_0000);
    check("header DONE_STATUS.OUT_SAT", lip_regs_field(12), 32'h0000_0100);
  endtask

  // Read-write registers with full and partial strobes, read-only ignoring writes
  task automatic test_access_types();
    foreach (regs[i]) begin
      logic [31:0] value;
      logic [31:0] data;
      logic [31:0] previous;
      logic [ 3:0] strb;
      if (regs[i].name.substr(0, 10) == "LIP_REG_CH_") continue;
      unique case (regs[i].kind)
        K_RW: begin
          value = $urandom;
          if (regs[i].addr == 16'h00C) value[0] = 1'b0;
          wr(regs[i].addr, value);
          rd(regs[i].addr, data);
          check({"RW ", regs[i].name}, data, value & regs[i].mask);
          previous = data;
          value = $urandom;
          if (regs[i].addr == 16'h00C) value[0] = 1'b0;
          strb = 4'($urandom_range(1, 14));
          wr(regs[i].addr, value, strb);
          rd(regs[i].addr, data);
          for (int b = 0; b < 4; b++) if (strb[b]) previous[8*b+:8] = value[8*b+:8];
          check({"pstrb ", regs[i].name}, data, previous & regs[i].mask);
          wr(regs[i].addr, regs[i].reset);
        end
        K_CONST, K_LIVE: begin
          rd(regs[i].addr, previous);
          if (regs[i].addr inside {16'h030, 16'h034}) continue;
          wr(regs[i].addr, $urandom);
          rd(regs[i].addr, data);
          check({"RO ", regs[i].name}, data, previous);
        end
        K_WO: begin
          rd(regs[i].addr, data);
          check({"WO reads zero ", regs[i].name}, data, 0);
        end
        default: ;
      endcase
    end
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[] = '{
        16'h02C,
        16'h038,
        16'h03C,
        16'h09C,
        16'h0A0,
        16'h0FC,
        16'h150,
        16'h17C,
        16'h23C,
        16'h258,
        16'h27C,
        16'h2BC,
        16'h2D8,
        16'h300,
        16'h8000,
        16'hFFFC,
        16'h001,
        16'h102,
        16'h117,
        16'h042,
        16'h07D
    };
    logic [31:0] data;
    logic err;
    wr(16'h100, 32'h0000_ABCD);
    foreach (holes[i]) begin
      apb_access(1'b0, holes[i], '0, 4'd0, data, err);
      check($sformatf("pslverr read %04h", holes[i]), 32'(err), 1);
      check($sformatf("read zero %04h", holes[i]), data, 0);
      apb_access(1'b1, holes[i], 32'hFFFF_FFFF, 4'hF, data, err);
      check($sformatf("pslverr write %04h", holes[i]), 32'(err), 1);
    end
    expect_read("unmapped writes change nothing", 16'h100, 32'h0000_ABCD);
    expect_read("unmapped writes change nothing, P0", 16'h114, 32'h0);
    wr(16'h100, 32'h0);
  endtask

  task automatic test_commands();
    int submits0;
    int updates0;
    int resumes0;
    int aborts0  [2];
    submits0 = submits;
    updates0 = updates;
    resumes0 = resumes;
    aborts0  = aborts;
    wr(16'h010, 32'h1);
    wr(16'h010, 32'h2);
    wr(16'h010, 32'h4);
    wr(16'h010, 32'h10);
    wr(16'h010, 32'h20);
    wr(16'h010, 32'h37, 4'hE);
    repeat (2) @(negedge clk);
    check("SUBMIT pulses", 32'(submits - submits0), 1);
    check("UPDATE pulses", 32'(updates - updates0), 1);
    check("RESUME pulses", 32'(resumes - resumes0), 1);
    check("ABORT0 pulses", 32'(aborts[0] - aborts0[0]), 1);
    check("ABORT1 pulses", 32'(aborts[1] - aborts0[1]), 1);

    // All bits in one write give pulses in the same cycle
    fork
      wr(16'h010, 32'h37);
      begin
        @(posedge job.submit);
        #1;
        check("combined pulses", {job.update, job.resume, job.abort}, 32'hF);
      end
    join
  endtask

  task automatic test_results();
    job.submit_done = 1'b1;
    job.submit_ok = 1'b0;
    job.submit_reason = RSN_RELEASED;
    job.submit_slot = 3'd5;
    expect_read("SUBMIT_RESULT fields", 16'h018, 32'h0000_0581);
    job.submit_ok = 1'b1;
    job.submit_reason = RSN_OK;
    expect_read("SUBMIT_RESULT ok", 16'h018, 32'h0000_0503);
    job.update_done = 1'b1;
    job.update_ok = 1'b0;
    job.update_reason = RSN_NO_JOB;
    expect_read("UPDATE_RESULT fields", 16'h020, 32'h0000_00C1);
    wr(16'h01C, 32'h6);
    check("update_slot to seq", 32'(job.update_slot), 6);
    wr(16'h00C, 32'h2);
    check("step to seq", 32'(job.step), 1);
    wr(16'h00C, 32'h0);
    check("step off", 32'(job.step), 0);

    job.queue_count = 4'd7;
    job.active = 1'b1;
    job.held = 1'b1;
    job.active_pass = PASS_C;
    job.active_slot = 3'd4;
    job.rec_count = 4'd8;
    axi_idle = 1'b1;
    expect_read("STATUS fields", 16'h014, 32'h0008_4577);
    job.rec_count = 5'd16;
    expect_read("STATUS.DONE_COUNT of 16", 16'h014, 32'h0010_4577);
    job.queue_count = '0;
    job.active = 1'b0;
    job.held = 1'b0;
    job.active_pass = PASS_NONE;
    job.active_slot = '0;
    job.rec_count = '0;
    axi_idle = 1'b0;
    expect_read("STATUS idle bit low", 16'h014, 32'h0);
  endtask

  task automatic test_records();
    job_record_t record;
    int pops0;
    record.tag = 16'hBEEF;
    record.slot = 3'd6;
    record.channel = 1'b1;
    record.status = 8'hC6;
    record.err_addr = 40'hA5_1234_5640;
    record.slot_bad_count = 32'd17;
    record.nonfinite_count = 32'd99;
    job.rec = record;
    job.rec_valid = 1'b0;
    expect_read("DONE_TAG empty", 16'h080, 32'h0);
    expect_read("DONE_STATUS empty", 16'h084, 32'h0);
    job.rec_valid = 1'b1;
    expect_read("DONE_TAG", 16'h080, 32'h8016_BEEF);
    expect_read("DONE_STATUS", 16'h084, 32'hC6);
    expect_read("DONE_ERR_ADDR_LO", 16'h088, 32'h1234_5640);
    expect_read("DONE_ERR_ADDR_HI", 16'h08C, 32'hA5);
    expect_read("DONE_SLOT_BAD", 16'h090, 32'd17);
    expect_read("DONE_NONFINITE", 16'h094, 32'd99);
    pops0 = pops;
    wr(16'h098, 32'h0);
    wr(16'h098, 32'hFFFF_FFFF, 4'h0);
    repeat (2) @(negedge clk);
    check("DONE_POP pulses", 32'(pops - pops0), 1);
    job.rec_valid = 1'b0;
  endtask

  task automatic test_irq();
    logic [31:0] data;

    // Each source sets its bit
    wr(16'h024, 32'hFFFF_FFFF);
    wr(16'h028, 32'h0);
    @(negedge clk);
    job.job_done = 1'b1;
    @(negedge clk);
    job.job_done  = 1'b0;
    job.job_error = 1'b1;
    @(negedge clk);
    job.job_error  = 1'b0;
    job.hold_event = 1'b1;
    @(negedge clk);
    job.hold_event = 1'b0;
    expect_read("IRQ job bits", 16'h024, 32'h7);
    check("irq low while disabled", 32'(irq), 0);
    for (int ch = 0; ch < 2; ch++) begin
      @(negedge clk);
      ingest.evt[ch] = 4'b1111;
      @(negedge clk);
      ingest.evt[ch] = 4'b0000;
    end
    expect_read("IRQ ingest bits", 16'h024, 32'h0FF7);

    // Clear with strobes: byte 1 only
    wr(16'h024, 32'hFFFF_FFFF, 4'b0010);
    expect_read("IRQ W1C byte 1", 16'h024, 32'h00F7);
    wr(16'h024, 32'h0000_0005);
    expect_read("IRQ W1C bits 0 and 2", 16'h024, 32'h00F2);

    // Enable gates the level
    wr(16'h028, 32'h0000_0002);
    #1;
    check("irq high when enabled", 32'(irq), 1);
    wr(16'h024, 32'h0000_0002);
    #1;
    check("irq low after clear", 32'(irq), 0);

    // A set in the cycle of the clear wins
    @(negedge clk);
    job.job_done = 1'b1;
    @(negedge clk);
    job.job_done = 1'b0;
    fork
      wr(16'h024, 32'h0000_0001);
      begin
        @(negedge clk);
        @(negedge clk);
        job.job_done = 1'b1;
        @(negedge clk);
        job.job_done = 1'b0;
      end
    join
    rd(16'h024, data);
    check("set wins over clear", data & 32'h1, 32'h1);
    wr(16'h024, 32'hFFFF_FFFF);
    expect_read("IRQ all clear", 16'h024, 32'h0);

    // QUIESCED rises when QUIESCE is set and the port is idle
    wr(16'h00C, 32'h1);
    check("quiesce output", 32'(quiesce), 1);
    expect_read("STATUS not quiesced while busy", 16'h014, 32'h0);
    axi_idle = 1'b1;
    expect_read("STATUS quiesced", 16'h014, 32'h9);
    expect_read("IRQ quiesced", 16'h024, 32'h1000);
    wr(16'h00C, 32'h0);
    check("quiesce released", 32'(quiesce), 0);
    axi_idle = 1'b0;
    wr(16'h024, 32'hFFFF_FFFF);
  endtask

  task automatic test_channels();
    for (int ch = 0; ch < 2; ch++) begin
      logic [15:0] base;
      base = 16'h040 + 16'(ch) * 16'h20;

      // Unlocked configuration reaches ingest
      wr(base + 16'h04, 32'h0000_0C0B);
      wr(base + 16'h08, 32'h1234_5678);
      wr(base + 16'h0C, 32'h0000_00AB);
      wr(base + 16'h10, 32'h8765_4321);
      wr(base + 16'h14, 32'h0000_00CD);
      wr(base + 16'h18, 32'd99);
      wr(base + 16'h1C, 32'd7);
      check("cfg log2_nr", 32'(ingest.cfg[ch].log2_nr), 32'hB);
      check("cfg log2_slots", 32'(ingest.cfg[ch].log2_slots), 32'hC);
      check("cfg ring base", ingest.cfg[ch].ring_base[31:0], 32'h1234_5640);
      check("cfg ring base hi", 32'(ingest.cfg[ch].ring_base[39:32]), 32'hAB);
      check("cfg status base", ingest.cfg[ch].status_base[31:0], 32'h8765_4300);
      check("cfg gap limit", ingest.cfg[ch].gap_limit, 99);
      check("cfg dup window", ingest.cfg[ch].dup_window, 7);

      // Locked by a job of the channel
      job.chan_jobs[ch] = 1'b1;
      wr(base + 16'h04, 32'h0000_0809);
      wr(base + 16'h08, 32'h0);
      expect_read("locked CFG unchanged", base + 16'h04, 32'h0000_0C0B);
      expect_read("locked RING_BASE unchanged", base + 16'h08, 32'h1234_5640);
      expect_read("CFG_REJECT set", 16'h024, 32'h2000);
      wr(base + 16'h18, 32'd65);
      expect_read("GAP_LIMIT not locked", base + 16'h18, 32'd65);
      wr(16'h024, 32'h2000);
      job.chan_jobs[ch] = 1'b0;

      // Locked by ENABLE, which itself stays writable
      wr(base + 16'h00, 32'h1);
      check("enable to ingest", 32'(ingest.cfg[ch].enable), 1);
      wr(base + 16'h14, 32'h0);
      expect_read("enabled STATUS_BASE_HI unchanged", base + 16'h14, 32'hCD);
      expect_read("CFG_REJECT set by enable", 16'h024, 32'h2000);
      wr(16'h024, 32'h2000);
      wr(base + 16'h00, 32'h0);
      wr(base + 16'h04, 32'h0000_0809);
      expect_read("unlocked CFG", base + 16'h04, 32'h0000_0809);
      expect_read("no CFG_REJECT when unlocked", 16'h024, 32'h0);
    end
  endtask

  task automatic test_release();
    job.release_pt[0] = 32'h1122_3344;
    job.release_pt[1] = 32'h5566_7788;
    expect_read("CH0_RELEASE reads RP", 16'h030, 32'h1122_3344);
    expect_read("CH1_RELEASE reads RP", 16'h034, 32'h5566_7788);
    wr(16'h030, 32'hAABB_CCDD);
    repeat (2) @(negedge clk);
    check("release write pulse", 32'(releases[0]), 1);
    check("release value", last_release[0], 32'hAABB_CCDD);
    wr(16'h034, 32'h0000_EE00, 4'b0010);
    repeat (2) @(negedge clk);
    check("release write pulse ch1", 32'(releases[1]), 1);
    check("release strobed bytes from RP", last_release[1], 32'h5566_EE88);
    job.release_pt = '0;
  endtask

  // 64-bit counters read as a pair while they change every cycle
  // Stand-in copy engine of lip_seq: after an accepted request it steps the
  // row index and keeps copy_busy high for its rows and one more cycle, and
  // collects the staging rows that lip_csr returns a cycle later
  prm_row_t copied[PRM_ROWS];
  int copy_rows = 0;
  bit copy_on_request = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      job.copy_busy <= 1'b0;
      job.copy_row <= '0;
      copy_rows = 0;
    end else begin
      if (job.copy_busy) begin
        if (int'(job.copy_row) >= 1 && int'(job.copy_row) <= PRM_ROWS)
          copied[int'(job.copy_row) - 1] = job.copy_data;
        if (int'(job.copy_row) == copy_rows) begin
          job.copy_busy <= 1'b0;
        end else begin
          job.copy_row <= job.copy_row + 1'b1;
        end
      end else if (copy_on_request && (job.submit || job.update)) begin
        job.copy_busy <= 1'b1;
        job.copy_row <= '0;
        copy_rows = job.submit ? PRM_ROWS : PRM_UPDATE_ROWS;
      end
    end
  end

  // Staging rows as the interface specification maps the staging bank, and
  // the hold of the access after SUBMIT or UPDATE
  task automatic test_copy();
    job_prm_t want;
    logic [31:0] data;
    want = '0;
    want.tag = 16'hBEEF;
    want.channel = 1'b1;
    want.mode = MODE_CS;
    want.replica = 1'b1;
    want.hold_raw = 1'b1;
    want.out_fmt = FMT_POWER_U16;
    want.looks_rg_m1 = 3'd5;
    want.looks_az_m1 = 3'd6;
    want.log2_nr = 4'd11;
    want.log2_np = 4'd12;
    want.chirp_len = 15'h5A5C;
    want.aperture = 15'h3218;
    want.az_start = 14'h2ABC;
    want.p0 = 32'hDEAD_BEE1;
    want.work_base = 40'hA1_2345_6780;
    want.out_base = 40'hB2_3456_7800;
    want.out_stride = 32'h0001_2340;
    want.rtable_base = 40'hC3_4567_8000;
    want.atable_base = 40'hD4_5678_0000;
    want.dce_base = 40'hE5_6780_0040;
    want.out_scale = 32'h3F80_0001;
    want.aux_base = 40'hF6_7800_00C0;
    for (int i = 0; i < GEO_WORDS; i++) want.geo[i] = $urandom;
    wr(16'h100, {1'b0, want.looks_az_m1, 1'b0, want.looks_rg_m1, 2'b00, want.out_fmt, want.hold_raw,
                 want.replica, want.mode, want.channel, want.tag});
    wr(16'h104, {24'd0, want.log2_np, want.log2_nr});
    wr(16'h108, 32'(want.chirp_len));
    wr(16'h10C, 32'(want.aperture));
    wr(16'h110, 32'(want.az_start));
    wr(16'h114, want.p0);
    wr(16'h118, want.work_base[31:0]);
    wr(16'h11C, 32'(want.work_base[39:32]));
    wr(16'h120, want.out_base[31:0]);
    wr(16'h124, 32'(want.out_base[39:32]));
    wr(16'h128, want.out_stride);
    wr(16'h12C, want.rtable_base[31:0]);
    wr(16'h130, 32'(want.rtable_base[39:32]));
    wr(16'h134, want.atable_base[31:0]);
    wr(16'h138, 32'(want.atable_base[39:32]));
    wr(16'h13C, want.dce_base[31:0]);
    wr(16'h140, 32'(want.dce_base[39:32]));
    wr(16'h144, want.out_scale);
    wr(16'h148, want.aux_base[31:0]);
    wr(16'h14C, 32'(want.aux_base[39:32]));
    for (int i = 0; i < GEO_WORDS; i++) wr(16'(16'h180 + 4 * i), want.geo[i]);
    check("checked fields to lip_seq", 32'(job.stage == stage_view(want)), 1);

    // SUBMIT: every row, and a staging write right after it waits for the copy
    copy_on_request = 1;
    waits_allowed = 1;
    wr(16'h010, 32'h1);
    wr(16'h114, 32'h1111_2222);
    check("access after SUBMIT waits", 32'(last_wait > 0), 1);
    check("copy finished before the held access", 32'(job.copy_busy), 0);
    for (int r = 0; r < PRM_ROWS; r++) check($sformatf("SUBMIT row %0d", r), 32'(copied[r] == prm_row(want, prm_row_idx_t'(r))), 1);
    expect_read("held write lands after the copy", 16'h114, 32'h1111_2222);
    check("no wait without a copy", 32'(last_wait), 0);

    // UPDATE copies its rows, and an access after a rejected request (no
    // copy) does not wait
    want.p0 = 32'h1111_2222;
    wr(16'h010, 32'h2);
    expect_read("read after UPDATE", 16'h110, 32'(want.az_start));
    check("read after UPDATE waited", 32'(last_wait > 0), 1);
    for (int r = 0; r < PRM_UPDATE_ROWS; r++) check($sformatf("UPDATE row %0d", r), 32'(copied[r] == prm_row(want, prm_row_idx_t'(r))), 1);
    copy_on_request = 0;
    wr(16'h010, 32'h1);
    expect_read("read after a rejected SUBMIT", 16'h114, 32'h1111_2222);
    check("no wait after a rejected SUBMIT", 32'(last_wait), 0);
    waits_allowed = 0;
  endtask

  task automatic test_wide_counters();
    logic [6:0] lo_offsets[5] = '{7'h00, 7'h08, 7'h40, 7'h48, 7'h50};
    for (int ch = 0; ch < 2; ch++) begin
      ingest.stat[ch].pulses  = 64'h0000_0004_FFFF_FFF4;
      ingest.stat[ch].samples = 64'h0000_0010_FFFF_FFE0;
      ingest.stat[ch].sum_i   = 64'h0000_0000_0000_0010;
      ingest.stat[ch].sum_q   = 64'h7FFF_FFFF_FFFF_FFE8;
      ingest.stat[ch].power   = 64'hFFFF_FFFF_FFFF_FF90;
    end
    counting = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int ch = 0; ch < 2; ch++) begin
        for (int k = 0; k < 5; k++) begin
          logic [15:0] lo_addr;
          logic [63:0] snapshot;
          logic [31:0] lo;
          logic [31:0] hi;
          logic err;
          lo_addr = 16'h200 + 16'(ch) * 16'h80 + 16'(lo_offsets[k]);
          @(negedge clk);
          apb.psel   = 1'b1;
          apb.pwrite = 1'b0;
          apb.paddr  = lo_addr;
          apb.pstrb  = 4'd0;
          @(negedge clk);
          apb.penable = 1'b1;
          #4;
          lo = apb.prdata;
          unique case (k)
            0: snapshot = ingest.stat[ch].pulses;
            1: snapshot = ingest.stat[ch].samples;
            2: snapshot = ingest.stat[ch].sum_i;
            3: snapshot = ingest.stat[ch].sum_q;
            default: snapshot = ingest.stat[ch].power;
          endcase
          @(negedge clk);
          apb.psel = 1'b0;
          apb.penable = 1'b0;

          // Another counter's LO in between must not disturb the capture
          apb_access(1'b0, 16'h200 + 16'(1 - ch) * 16'h80 + 16'(lo_offsets[4-k]), '0, 4'd0, hi,
                     err);
          repeat (round * 3) @(posedge clk);
          apb_access(1'b0, lo_addr + 16'h4, '0, 4'd0, hi, err);
          check($sformatf("atomic 64-bit ch%0d counter %0d", ch, k), hi, snapshot[63:32]);
          check($sformatf("atomic 64-bit low ch%0d counter %0d", ch, k), lo, snapshot[31:0]);
        end
      end
    end
    counting = 1'b0;

    // Plain statistics map to their fields
    ingest.stat[1].gap_events = 32'd1;
    ingest.stat[1].gap_pulses = 32'd2;
    ingest.stat[1].first_missing = 32'd3;
    ingest.stat[1].duplicates = 32'd4;
    ingest.stat[1].resyncs = 32'd5;
    ingest.stat[1].short_pulses = 32'd6;
    ingest.stat[1].long_pulses = 32'd7;
    ingest.stat[1].overflows = 32'd8;
    ingest.stat[1].write_errors = 32'd9;
    ingest.stat[1].last_count = 32'd10;
    ingest.stat[1].last_valid = 1'b1;
    for (int i = 0; i < 10; i++) begin
      expect_read($sformatf("stat word %0d", i), 16'h290 + 16'(4 * i), 32'(i + 1));
    end
    expect_read("LAST_VALID", 16'h2B8, 32'h1);
    expect_read("channel 0 untouched", 16'h210, 32'h0);
  endtask

  // JOB_AUX_BASE_HI keeps address bits 39:32 in bits 7:0, and bits 31:8 read as 0
  task automatic test_aux_base();
    logic [31:0] neighbors[3];
    logic [15:0] neighbor_addr[3] = '{16'h144, 16'h130, 16'h180};
    foreach (neighbor_addr[i]) rd(neighbor_addr[i], neighbors[i]);
    wr(16'h148, 32'h1357_9BC0);
    wr(16'h14C, 32'hFFFF_FFFF);
    expect_read("AUX_BASE_HI all ones", 16'h14C, 32'h0000_00FF);
    wr(16'h14C, 32'hA5A5_A53C);
    expect_read("AUX_BASE_HI keeps bits 7:0", 16'h14C, 32'h0000_003C);
    wr(16'h14C, 32'hFFFF_FF00, 4'b1110);
    expect_read("AUX_BASE_HI upper bytes only", 16'h14C, 32'h0000_003C);
    wr(16'h14C, 32'h0000_00C9, 4'b0001);
    expect_read("AUX_BASE_HI low byte only", 16'h14C, 32'h0000_00C9);
    expect_read("AUX_BASE_LO untouched by HI", 16'h148, 32'h1357_9BC0);
    foreach (neighbor_addr[i]) begin
      expect_read($sformatf("AUX_BASE_HI writes leave %04h", neighbor_addr[i]), neighbor_addr[i],
                  neighbors[i]);
    end
  endtask

  initial begin
    stand_in_reset();
    build_map();
    test_reset();
    test_reset_values();
    test_header();
    test_access_types();
    test_unmapped();
    test_commands();
    test_results();
    test_records();
    test_irq();
    test_channels();
    test_release();
    test_wide_counters();
    test_copy();
    test_aux_base();

    // Reset in mid-traffic clears the registers again
    wr(16'h028, 32'h3FF7);
    wr(16'h114, 32'hDEAD_BEEF);
    wr(16'h14C, 32'h0000_00E7);
    stand_in_reset();
    test_reset();
    expect_read("IRQ_ENABLE after second reset", 16'h028, 32'h0);
    expect_read("JOB_AUX_BASE_HI after second reset", 16'h14C, 32'h0);

    $display("tb_csr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_csr failed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_csr: timeout");
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME ("tb_csr"),
      .LIMIT(64'd14_000)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
