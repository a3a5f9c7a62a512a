// Gate-level reset check of the whole block, started from X
`timescale 1ns / 10ps
module lip_top_gls_tb;

  localparam int RESET_CYCLES = 16;
  localparam int APB_WAIT_MAX = 16;
  localparam logic [31:0] LIP_ID = 32'h4C49_5046;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0008;

  // Build register of the RD build at the synthesized size
  localparam int GLS_LOG2_N = `GLS_LOG2_N;
  localparam logic [31:0] BUILD_RD_VALUE = 32'(GLS_LOG2_N) << 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Register port
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // Memory port
  wire [3:0] awid;
  wire [39:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire [3:0] awqos;
  wire awvalid;
  wire [255:0] wdata;
  wire [31:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;
  wire [3:0] arid;
  wire [39:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arlock;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire [3:0] arqos;
  wire arvalid;
  wire rready;

  // Digitizers and interrupt
  wire tready0;
  wire tready1;
  wire irq;

  int failures = 0;
  int checks = 0;

  always #1.5 clk = ~clk;

  // Memory and digitizers stay idle
  lip_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_pstrb   (pstrb),
      .s_apb_pprot   (pprot),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awlock  (awlock),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_awqos   (awqos),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     (4'd0),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (bready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arlock  (arlock),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_arqos   (arqos),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     (4'd0),
      .m_axi_rdata   (256'd0),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (rready),
      .s0_axis_tvalid(1'b0),
      .s0_axis_tready(tready0),
      .s0_axis_tdata (32'd0),
      .s0_axis_tlast (1'b0),
      .s1_axis_tvalid(1'b0),
      .s1_axis_tready(tready1),
      .s1_axis_tdata (32'd0),
      .s1_axis_tlast (1'b0),
      .irq           (irq)
  );

  task automatic expect_known(input string name, input logic [63:0] value);
    checks++;
    if ($isunknown(value)) begin
      $display("lip_top gls: %s is %b at %0t", name, value, $time);
      failures++;
    end
  endtask

  task automatic expect_low(input string name, input logic value);
    checks++;
    if (value !== 1'b0) begin
      $display("lip_top gls: %s is %b in reset at %0t", name, value, $time);
      failures++;
    end
  endtask

  task automatic check_controls();
    expect_known("s_apb_pready", 64'(pready));
    expect_known("s_apb_pslverr", 64'(pslverr));
    expect_known("m_axi_awvalid", 64'(awvalid));
    expect_known("m_axi_wvalid", 64'(wvalid));
    expect_known("m_axi_bready", 64'(bready));
    expect_known("m_axi_arvalid", 64'(arvalid));
    expect_known("m_axi_rready", 64'(rready));
    expect_known("m_axi_awid", 64'(awid));
    expect_known("m_axi_arid", 64'(arid));
    expect_known("m_axi_awlen", 64'(awlen));
    expect_known("m_axi_arlen", 64'(arlen));
    expect_known("m_axi_wlast", 64'(wlast));
    expect_known("s0_axis_tready", 64'(tready0));
    expect_known("s1_axis_tready", 64'(tready1));
    expect_known("irq", 64'(irq));
  endtask

  task automatic check_idle_in_reset();
    expect_low("s_apb_pready", pready);
    expect_low("m_axi_awvalid", awvalid);
    expect_low("m_axi_wvalid", wvalid);
    expect_low("m_axi_bready", bready);
    expect_low("m_axi_arvalid", arvalid);
    expect_low("m_axi_rready", rready);
    expect_low("s0_axis_tready", tready0);
    expect_low("s1_axis_tready", tready1);
  endtask

  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected,
                          input string name);
    int wait_cycles;
    psel  = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    #0.5;
    while (pready !== 1'b1 && wait_cycles < APB_WAIT_MAX) begin
      @(negedge clk);
      #0.5;
      wait_cycles++;
    end
    checks++;
    if (pready !== 1'b1 || prdata !== expected || pslverr !== 1'b0) begin
      $display("lip_top gls: %s read returned %h, expected %h, pready %b, pslverr %b", name,
               prdata, expected, pready, pslverr);
      failures++;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    // The first edges load the reset values, so the ports are judged from the third cycle
    repeat (2) @(posedge clk);
    repeat (RESET_CYCLES - 2) begin
      @(negedge clk);
      check_idle_in_reset();
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Every control output is known from the first cycle out of reset
    repeat (8) begin
      @(negedge clk);
      check_controls();
    end

    apb_read(REG_ID, LIP_ID, "ID");
    apb_read(REG_BUILD, BUILD_RD_VALUE, "BUILD");
    repeat (4) begin
      @(negedge clk);
      check_controls();
    end

    $display("lip_top gls: %0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1);
    $finish;
  end

endmodule
