// Lippe-IFP top level. Units talk through interfaces; the ports are flat and
// every ready and valid output is held low while rst_n is low. BUILD selects
// the RD build, with lip_rcmc, or the CS build, with the chirp-scaling passes.
module lip_top
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [15:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    // Memory port, write address
    output logic [ 3:0] m_axi_awid,
    output logic [39:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awlock,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic [ 3:0] m_axi_awqos,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,

    // Memory port, write data
    output logic [255:0] m_axi_wdata,
    output logic [ 31:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,

    // Memory port, write response
    input  logic [3:0] m_axi_bid,
    input  logic [1:0] m_axi_bresp,
    input  logic       m_axi_bvalid,
    output logic       m_axi_bready,

    // Memory port, read address
    output logic [ 3:0] m_axi_arid,
    output logic [39:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic        m_axi_arlock,
    output logic [ 3:0] m_axi_arcache,
    output logic [ 2:0] m_axi_arprot,
    output logic [ 3:0] m_axi_arqos,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,

    // Memory port, read data
    input  logic [  3:0] m_axi_rid,
    input  logic [255:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    // Digitizer channel 0
    input  logic        s0_axis_tvalid,
    output logic        s0_axis_tready,
    input  logic [31:0] s0_axis_tdata,
    input  logic        s0_axis_tlast,

    // Digitizer channel 1
    input  logic        s1_axis_tvalid,
    output logic        s1_axis_tready,
    input  logic [31:0] s1_axis_tdata,
    input  logic        s1_axis_tlast,

    output logic irq
);

  // Interfaces
  lip_apb_if apb ();
  lip_axis_if axis0 ();
  lip_axis_if axis1 ();
  lip_job_if job ();
  lip_pass_if pass_bus ();
  lip_evt_if evt ();
  lip_ingest_if ingest_bus ();
  lip_wr_if wr_ingest0 ();
  lip_wr_if wr_ingest1 ();
  lip_wr_if wr_ct ();
  lip_wr_if wr_out ();
  lip_wr_if wr_dce ();
  lip_rd_if rd_ct ();
  lip_raw_if raw_tap ();

  lip_stream_if #(.LANES(2)) ct_rd ();
  lip_stream_if #(.LANES(2)) ct_wr ();
  lip_stream_if #(.LANES(1)) fft0_in ();
  lip_stream_if #(.LANES(1)) fft0_out ();
  lip_stream_if #(.LANES(1)) fft1_in ();
  lip_stream_if #(.LANES(1)) fft1_out ();
  lip_stream_if #(.LANES(2)) spmul_in ();
  lip_stream_if #(.LANES(2)) spmul_out ();
  lip_stream_if #(.LANES(1)) spmul_in2 ();
  lip_stream_if #(.LANES(1)) spmul_out2 ();
  lip_stream_if #(.LANES(1)) spmul_in3 ();
  lip_stream_if #(.LANES(1)) spmul_out3 ();
  lip_stream_if #(.LANES(1)) phgen_table ();
  lip_stream_if #(.LANES(1)) phgen_chirp ();
  lip_stream_if #(.LANES(2)) rcmc_in ();
  lip_stream_if #(.LANES(2)) rcmc_out ();
  lip_stream_if #(.LANES(2)) out_in ();
  lip_phasor_if phasor_bus ();
  lip_shift_if shift_bus ();
  lip_phasor_if cs_phasor1 ();
  lip_phasor_if cs_phasor2 ();
  lip_phasor_if cs_phasor3 ();

  fft_cfg_t fft0_cfg;
  fft_cfg_t fft1_cfg;
  logic quiesce;
  logic axi_idle;
  logic irq_int;

  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic axi_arvalid;
  logic axi_rready;
  logic apb_pready;

  // Register port
  assign apb.psel = s_apb_psel;
  assign apb.penable = s_apb_penable;
  assign apb.pwrite = s_apb_pwrite;
  assign apb.paddr = s_apb_paddr;
  assign apb.pwdata = s_apb_pwdata;
  assign apb.pstrb = s_apb_pstrb;
  assign apb.pprot = s_apb_pprot;
  assign apb_pready = apb.pready;
  assign s_apb_prdata = apb.prdata;
  assign s_apb_pready = rst_n & apb_pready;
  assign s_apb_pslverr = apb.pslverr;

  // Digitizer ports
  assign axis0.tvalid = s0_axis_tvalid;
  assign axis0.tdata = s0_axis_tdata;
  assign axis0.tlast = s0_axis_tlast;
  assign s0_axis_tready = rst_n & axis0.tready;
  assign axis1.tvalid = s1_axis_tvalid;
  assign axis1.tdata = s1_axis_tdata;
  assign axis1.tlast = s1_axis_tlast;
  assign s1_axis_tready = rst_n & axis1.tready;

  // Memory port handshakes
  assign m_axi_awvalid = rst_n & axi_awvalid;
  assign m_axi_wvalid = rst_n & axi_wvalid;
  assign m_axi_bready = rst_n & axi_bready;
  assign m_axi_arvalid = rst_n & axi_arvalid;
  assign m_axi_rready = rst_n & axi_rready;

  assign irq = irq_int;

  if (BUILD != BUILD_RD && BUILD != BUILD_CS) begin : g_build_check
    $error("lip_top: BUILD %0d is neither RD (0) nor CS (1)", BUILD);
  end

  // Migration correction, RD build only. Without it the unit reports idle
  // and its streams stay quiet.
  if (BUILD == BUILD_RD) begin : g_rd
    lip_rcmc #(
        .LOG2_N(LOG2_N)
    ) u_rcmc (
        .clk(clk),
        .rst_n(rst_n),
        .pass(pass_bus),
        .busy(pass_bus.busy[UNIT_RCMC]),
        .in(rcmc_in),
        .out(rcmc_out),
        .shift(shift_bus),
        .evt(evt)
    );
  end else begin : g_cs
    assign pass_bus.busy[UNIT_RCMC] = 1'b0;
    assign evt.shift_sat = 1'b0;
    assign rcmc_in.ready = 1'b0;
    assign rcmc_out.valid = 1'b0;
    assign rcmc_out.data = '0;
    assign rcmc_out.last = 1'b0;
    assign rcmc_out.eop = 1'b0;
    assign rcmc_out.tag = '0;
    assign shift_bus.ready = 1'b0;
  end

  lip_csr #(
      .BUILD(BUILD),
      .LOG2_N(LOG2_N)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .job(job),
      .ingest(ingest_bus),
      .quiesce(quiesce),
      .axi_idle(axi_idle),
      .irq(irq_int)
  );

  lip_seq #(
      .BUILD(BUILD),
      .LOG2_N(LOG2_N)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .pass(pass_bus),
      .evt(evt),
      .ingest(ingest_bus)
  );

  lip_ingest #(
      .BUILD(BUILD),
      .LOG2_N(LOG2_N)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .axis0(axis0),
      .axis1(axis1),
      .wr0(wr_ingest0),
      .wr1(wr_ingest1),
      .ctl(ingest_bus)
  );

  lip_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .wr_ingest0(wr_ingest0),
      .wr_ingest1(wr_ingest1),
      .wr_ct(wr_ct),
      .wr_out(wr_out),
      .wr_dce(wr_dce),
      .rd_ct(rd_ct),
      .evt(evt),
      .quiesce(quiesce),
      .idle(axi_idle),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(axi_rready)
  );

  lip_ct #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_ct (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(pass_bus.busy[UNIT_CT]),
      .rd(rd_ct),
      .wr(wr_ct),
      .rd_out(ct_rd),
      .wr_in(ct_wr),
      .raw(raw_tap),
      .evt(evt)
  );

  lip_route #(
      .BUILD(BUILD)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .ct_rd(ct_rd),
      .ct_wr(ct_wr),
      .fft0_in(fft0_in),
      .fft0_out(fft0_out),
      .fft1_in(fft1_in),
      .fft1_out(fft1_out),
      .spmul_in(spmul_in),
      .spmul_out(spmul_out),
      .spmul_in2(spmul_in2),
      .spmul_out2(spmul_out2),
      .spmul_in3(spmul_in3),
      .spmul_out3(spmul_out3),
      .phgen_table(phgen_table),
      .phgen_chirp(phgen_chirp),
      .rcmc_in(rcmc_in),
      .rcmc_out(rcmc_out),
      .out_in(out_in),
      .fft0_cfg(fft0_cfg),
      .fft1_cfg(fft1_cfg)
  );

  lip_fft #(
      .LOG2_N(LOG2_N)
  ) u_fft0 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(fft0_cfg),
      .flush(pass_bus.ctl.stop),
      .busy(pass_bus.busy[UNIT_FFT0]),
      .in(fft0_in),
      .out(fft0_out)
  );

  lip_fft #(
      .LOG2_N(LOG2_N)
  ) u_fft1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(fft1_cfg),
      .flush(pass_bus.ctl.stop),
      .busy(pass_bus.busy[UNIT_FFT1]),
      .in(fft1_in),
      .out(fft1_out)
  );

  lip_spmul #(
      .LOG2_N(LOG2_N),
      .BUILD (BUILD)
  ) u_spmul (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(pass_bus.busy[UNIT_SPMUL]),
      .in(spmul_in),
      .out(spmul_out),
      .phasor(phasor_bus),
      .in2(spmul_in2),
      .out2(spmul_out2),
      .in3(spmul_in3),
      .out3(spmul_out3),
      .phasor1(cs_phasor1),
      .phasor2(cs_phasor2),
      .phasor3(cs_phasor3)
  );

  lip_phgen #(
      .LOG2_N(LOG2_N),
      .BUILD (BUILD)
  ) u_phgen (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(pass_bus.busy[UNIT_PHGEN]),
      .table_in(phgen_table),
      .chirp(phgen_chirp),
      .phasor(phasor_bus),
      .shift(shift_bus),
      .phasor1(cs_phasor1),
      .phasor2(cs_phasor2),
      .phasor3(cs_phasor3)
  );

  lip_dce #(
      .BUILD(BUILD),
      .LOG2_N(LOG2_N)
  ) u_dce (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(pass_bus.busy[UNIT_DCE]),
      .raw(raw_tap),
      .wr(wr_dce)
  );

  lip_out #(
      .LOG2_N(LOG2_N)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(pass_bus.busy[UNIT_OUT]),
      .in(out_in),
      .wr(wr_out),
      .evt(evt)
  );

endmodule
