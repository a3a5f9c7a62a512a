// lip_axi with flat ports for the layout flow
module lip_axi_pnr
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Writes from ingest0
    input  logic     wr_ingest0_aw_valid,
    output logic     wr_ingest0_aw_ready,
    input  addr_t    wr_ingest0_aw_addr,
    input  axi_len_t wr_ingest0_aw_len,
    input  logic     wr_ingest0_w_valid,
    output logic     wr_ingest0_w_ready,
    input  beat_t    wr_ingest0_w_data,
    input  strb_t    wr_ingest0_w_strb,
    input  logic     wr_ingest0_w_last,
    output logic     wr_ingest0_b_valid,
    output resp_t    wr_ingest0_b_resp,

    // Writes from ingest1
    input  logic     wr_ingest1_aw_valid,
    output logic     wr_ingest1_aw_ready,
    input  addr_t    wr_ingest1_aw_addr,
    input  axi_len_t wr_ingest1_aw_len,
    input  logic     wr_ingest1_w_valid,
    output logic     wr_ingest1_w_ready,
    input  beat_t    wr_ingest1_w_data,
    input  strb_t    wr_ingest1_w_strb,
    input  logic     wr_ingest1_w_last,
    output logic     wr_ingest1_b_valid,
    output resp_t    wr_ingest1_b_resp,

    // Writes from ct
    input  logic     wr_ct_aw_valid,
    output logic     wr_ct_aw_ready,
    input  addr_t    wr_ct_aw_addr,
    input  axi_len_t wr_ct_aw_len,
    input  logic     wr_ct_w_valid,
    output logic     wr_ct_w_ready,
    input  beat_t    wr_ct_w_data,
    input  strb_t    wr_ct_w_strb,
    input  logic     wr_ct_w_last,
    output logic     wr_ct_b_valid,
    output resp_t    wr_ct_b_resp,

    // Writes from out
    input  logic     wr_out_aw_valid,
    output logic     wr_out_aw_ready,
    input  addr_t    wr_out_aw_addr,
    input  axi_len_t wr_out_aw_len,
    input  logic     wr_out_w_valid,
    output logic     wr_out_w_ready,
    input  beat_t    wr_out_w_data,
    input  strb_t    wr_out_w_strb,
    input  logic     wr_out_w_last,
    output logic     wr_out_b_valid,
    output resp_t    wr_out_b_resp,

    // Writes from dce
    input  logic     wr_dce_aw_valid,
    output logic     wr_dce_aw_ready,
    input  addr_t    wr_dce_aw_addr,
    input  axi_len_t wr_dce_aw_len,
    input  logic     wr_dce_w_valid,
    output logic     wr_dce_w_ready,
    input  beat_t    wr_dce_w_data,
    input  strb_t    wr_dce_w_strb,
    input  logic     wr_dce_w_last,
    output logic     wr_dce_b_valid,
    output resp_t    wr_dce_b_resp,

    // Reads from lip_ct
    input  logic     rd_ct_ar_valid,
    output logic     rd_ct_ar_ready,
    input  addr_t    rd_ct_ar_addr,
    input  axi_len_t rd_ct_ar_len,
    output logic     rd_ct_r_valid,
    output beat_t    rd_ct_r_data,
    output logic     rd_ct_r_last,
    output resp_t    rd_ct_r_resp,

    // Error events
    output logic  evt_axi_err,
    output logic  evt_axi_err_write,
    output resp_t evt_axi_err_resp,
    output addr_t evt_axi_err_addr,

    input  logic quiesce,
    output logic idle,

    // Memory port
    output logic [3:0] m_axi_awid,
    output logic [39:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [255:0] m_axi_wdata,
    output logic [31:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [3:0] m_axi_arid,
    output logic [39:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  lip_wr_if wr_ingest0 ();
  lip_wr_if wr_ingest1 ();
  lip_wr_if wr_ct ();
  lip_wr_if wr_out ();
  lip_wr_if wr_dce ();
  lip_rd_if rd_ct ();
  lip_evt_if evt ();

  assign wr_ingest0.aw_valid = wr_ingest0_aw_valid;
  assign wr_ingest0.aw_addr = wr_ingest0_aw_addr;
  assign wr_ingest0.aw_len = wr_ingest0_aw_len;
  assign wr_ingest0.w_valid = wr_ingest0_w_valid;
  assign wr_ingest0.w_data = wr_ingest0_w_data;
  assign wr_ingest0.w_strb = wr_ingest0_w_strb;
  assign wr_ingest0.w_last = wr_ingest0_w_last;
  assign wr_ingest0_aw_ready = wr_ingest0.aw_ready;
  assign wr_ingest0_w_ready = wr_ingest0.w_ready;
  assign wr_ingest0_b_valid = wr_ingest0.b_valid;
  assign wr_ingest0_b_resp = wr_ingest0.b_resp;

  assign wr_ingest1.aw_valid = wr_ingest1_aw_valid;
  assign wr_ingest1.aw_addr = wr_ingest1_aw_addr;
  assign wr_ingest1.aw_len = wr_ingest1_aw_len;
  assign wr_ingest1.w_valid = wr_ingest1_w_valid;
  assign wr_ingest1.w_data = wr_ingest1_w_data;
  assign wr_ingest1.w_strb = wr_ingest1_w_strb;
  assign wr_ingest1.w_last = wr_ingest1_w_last;
  assign wr_ingest1_aw_ready = wr_ingest1.aw_ready;
  assign wr_ingest1_w_ready = wr_ingest1.w_ready;
  assign wr_ingest1_b_valid = wr_ingest1.b_valid;
  assign wr_ingest1_b_resp = wr_ingest1.b_resp;

  assign wr_ct.aw_valid = wr_ct_aw_valid;
  assign wr_ct.aw_addr = wr_ct_aw_addr;
  assign wr_ct.aw_len = wr_ct_aw_len;
  assign wr_ct.w_valid = wr_ct_w_valid;
  assign wr_ct.w_data = wr_ct_w_data;
  assign wr_ct.w_strb = wr_ct_w_strb;
  assign wr_ct.w_last = wr_ct_w_last;
  assign wr_ct_aw_ready = wr_ct.aw_ready;
  assign wr_ct_w_ready = wr_ct.w_ready;
  assign wr_ct_b_valid = wr_ct.b_valid;
  assign wr_ct_b_resp = wr_ct.b_resp;

  assign wr_out.aw_valid = wr_out_aw_valid;
  assign wr_out.aw_addr = wr_out_aw_addr;
  assign wr_out.aw_len = wr_out_aw_len;
  assign wr_out.w_valid = wr_out_w_valid;
  assign wr_out.w_data = wr_out_w_data;
  assign wr_out.w_strb = wr_out_w_strb;
  assign wr_out.w_last = wr_out_w_last;
  assign wr_out_aw_ready = wr_out.aw_ready;
  assign wr_out_w_ready = wr_out.w_ready;
  assign wr_out_b_valid = wr_out.b_valid;
  assign wr_out_b_resp = wr_out.b_resp;

  assign wr_dce.aw_valid = wr_dce_aw_valid;
  assign wr_dce.aw_addr = wr_dce_aw_addr;
  assign wr_dce.aw_len = wr_dce_aw_len;
  assign wr_dce.w_valid = wr_dce_w_valid;
  assign wr_dce.w_data = wr_dce_w_data;
  assign wr_dce.w_strb = wr_dce_w_strb;
  assign wr_dce.w_last = wr_dce_w_last;
  assign wr_dce_aw_ready = wr_dce.aw_ready;
  assign wr_dce_w_ready = wr_dce.w_ready;
  assign wr_dce_b_valid = wr_dce.b_valid;
  assign wr_dce_b_resp = wr_dce.b_resp;

  assign rd_ct.ar_valid = rd_ct_ar_valid;
  assign rd_ct.ar_addr = rd_ct_ar_addr;
  assign rd_ct.ar_len = rd_ct_ar_len;
  assign rd_ct_ar_ready = rd_ct.ar_ready;
  assign rd_ct_r_valid = rd_ct.r_valid;
  assign rd_ct_r_data = rd_ct.r_data;
  assign rd_ct_r_last = rd_ct.r_last;
  assign rd_ct_r_resp = rd_ct.r_resp;

  assign evt_axi_err = evt.axi_err;
  assign evt_axi_err_write = evt.axi_err_write;
  assign evt_axi_err_resp = evt.axi_err_resp;
  assign evt_axi_err_addr = evt.axi_err_addr;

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
      .idle(idle),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

endmodule
