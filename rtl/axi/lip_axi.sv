// AXI4 master port shared by ingest, lip_ct, lip_out and lip_dce. Write
// bursts are arbitrated with ingest first, and W beats leave in the order of
// their AWs (possibly ahead of the AW itself, which AXI4 allows). Every
// m_axi output comes from a register. While quiesce is high no new AR or AW
// is accepted, and idle reports that nothing is outstanding or waiting.
module lip_axi
  import lip_pkg::*;
  import lip_axi_pkg::*;
#(
    parameter int W_ORDER_DEPTH = 16,
    parameter int WR_TRACK_DEPTH = 128,
    parameter int RD_TRACK_DEPTH = 256,
    parameter int INGEST_OUTSTANDING = 256
) (
    input logic clk,
    input logic rst_n,

    lip_wr_if.axi  wr_ingest0,
    lip_wr_if.axi  wr_ingest1,
    lip_wr_if.axi  wr_ct,
    lip_wr_if.axi  wr_out,
    lip_wr_if.axi  wr_dce,
    lip_rd_if.axi  rd_ct,
    lip_evt_if.axi evt,

    input  logic quiesce,
    output logic idle,

    // Write address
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

    // Write data
    output logic [255:0] m_axi_wdata,
    output logic [ 31:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,

    // Write response
    input  logic [3:0] m_axi_bid,
    input  logic [1:0] m_axi_bresp,
    input  logic       m_axi_bvalid,
    output logic       m_axi_bready,

    // Read address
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

    // Read data
    input  logic [  3:0] m_axi_rid,
    input  logic [255:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready
);

  localparam logic [2:0] AXI_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;

  typedef struct packed {
    axi_id_t  id;
    addr_t    addr;
    axi_len_t len;
  } aw_t;

  typedef struct packed {
    addr_t    addr;
    axi_len_t len;
  } ar_t;

  // Sources as arrays, indexed by wr_src_t
  logic [WR_SRC_COUNT-1:0] src_aw_valid;
  addr_t [WR_SRC_COUNT-1:0] src_aw_addr;
  axi_len_t [WR_SRC_COUNT-1:0] src_aw_len;
  logic [WR_SRC_COUNT-1:0] src_aw_ready;
  logic [WR_SRC_COUNT-1:0] src_w_valid;
  beat_t [WR_SRC_COUNT-1:0] src_w_data;
  strb_t [WR_SRC_COUNT-1:0] src_w_strb;
  logic [WR_SRC_COUNT-1:0] src_w_last;
  logic [WR_SRC_COUNT-1:0] src_w_ready;
  logic [WR_SRC_COUNT-1:0] src_b_valid;
  resp_t src_b_resp;

  assign src_aw_valid = {
    wr_dce.aw_valid, wr_out.aw_valid, wr_ct.aw_valid, wr_ingest1.aw_valid, wr_ingest0.aw_valid
  };
  assign src_aw_addr = {
    wr_dce.aw_addr, wr_out.aw_addr, wr_ct.aw_addr, wr_ingest1.aw_addr, wr_ingest0.aw_addr
  };
  assign src_aw_len = {
    wr_dce.aw_len, wr_out.aw_len, wr_ct.aw_len, wr_ingest1.aw_len, wr_ingest0.aw_len
  };
  assign src_w_valid = {
    wr_dce.w_valid, wr_out.w_valid, wr_ct.w_valid, wr_ingest1.w_valid, wr_ingest0.w_valid
  };
  assign src_w_data = {
    wr_dce.w_data, wr_out.w_data, wr_ct.w_data, wr_ingest1.w_data, wr_ingest0.w_data
  };
  assign src_w_strb = {
    wr_dce.w_strb, wr_out.w_strb, wr_ct.w_strb, wr_ingest1.w_strb, wr_ingest0.w_strb
  };
  assign src_w_last = {
    wr_dce.w_last, wr_out.w_last, wr_ct.w_last, wr_ingest1.w_last, wr_ingest0.w_last
  };

  // Source handshakes, low in reset
  assign wr_ingest0.aw_ready = rst_n && src_aw_ready[SRC_INGEST0];
  assign wr_ingest1.aw_ready = rst_n && src_aw_ready[SRC_INGEST1];
  assign wr_ct.aw_ready = rst_n && src_aw_ready[SRC_CT];
  assign wr_out.aw_ready = rst_n && src_aw_ready[SRC_OUT];
  assign wr_dce.aw_ready = rst_n && src_aw_ready[SRC_DCE];

  assign wr_ingest0.w_ready = rst_n && src_w_ready[SRC_INGEST0];
  assign wr_ingest1.w_ready = rst_n && src_w_ready[SRC_INGEST1];
  assign wr_ct.w_ready = rst_n && src_w_ready[SRC_CT];
  assign wr_out.w_ready = rst_n && src_w_ready[SRC_OUT];
  assign wr_dce.w_ready = rst_n && src_w_ready[SRC_DCE];

  assign wr_ingest0.b_valid = rst_n && src_b_valid[SRC_INGEST0];
  assign wr_ingest1.b_valid = rst_n && src_b_valid[SRC_INGEST1];
  assign wr_ct.b_valid = rst_n && src_b_valid[SRC_CT];
  assign wr_out.b_valid = rst_n && src_b_valid[SRC_OUT];
  assign wr_dce.b_valid = rst_n && src_b_valid[SRC_DCE];

  assign wr_ingest0.b_resp = src_b_resp;
  assign wr_ingest1.b_resp = src_b_resp;
  assign wr_ct.b_resp = src_b_resp;
  assign wr_out.b_resp = src_b_resp;
  assign wr_dce.b_resp = src_b_resp;

  // Write address arbitration
  logic aw_skid_ready;
  logic order_ready;
  logic [WR_SRC_COUNT-1:0] wr_room;
  logic [WR_SRC_COUNT-1:0] aw_req;
  logic [WR_SRC_COUNT-1:0] aw_grant;
  logic aw_accept;
  wr_src_t aw_src;
  aw_t aw_in;
  aw_t aw_out;
  logic aw_out_valid;

  assign aw_req = src_aw_valid & wr_room & {WR_SRC_COUNT{!quiesce && aw_skid_ready && order_ready}};

  lip_axi_arb u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (aw_req),
      .grant(aw_grant)
  );

  assign src_aw_ready = aw_grant;
  assign aw_accept = aw_grant != '0;

  always_comb begin
    aw_src = SRC_INGEST0;
    for (int s = 0; s < WR_SRC_COUNT; s++) begin
      if (aw_grant[s]) aw_src = wr_src_t'(s);
    end
  end

  assign aw_in = '{id: source_id(aw_src), addr: src_aw_addr[aw_src], len: src_aw_len[aw_src]};

  lip_skid #(
      .WIDTH($bits(aw_t)),
      .RESET_OUT(1'b1)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_accept),
      .in_ready (aw_skid_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awvalid = rst_n && aw_out_valid;
  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;

  // Write data
  logic w_valid;

  lip_axi_wdata #(
      .ORDER_DEPTH(W_ORDER_DEPTH)
  ) u_wdata (
      .clk        (clk),
      .rst_n      (rst_n),
      .order_push (aw_accept),
      .order_src  (aw_src),
      .order_len  (aw_in.len),
      .order_ready(order_ready),
      .src_valid  (src_w_valid),
      .src_data   (src_w_data),
      .src_strb   (src_w_strb),
      .src_ready  (src_w_ready),
      .m_valid    (w_valid),
      .m_ready    (m_axi_wready),
      .m_data     (m_axi_wdata),
      .m_strb     (m_axi_wstrb),
      .m_last     (m_axi_wlast)
  );

  assign m_axi_wvalid = rst_n && w_valid;

  // Read address
  logic ar_skid_ready;
  logic rd_room;
  logic ar_accept;
  ar_t  ar_out;
  logic ar_out_valid;

  assign rd_ct.ar_ready = rst_n && !quiesce && ar_skid_ready && rd_room;
  assign ar_accept = rd_ct.ar_valid && rd_ct.ar_ready;

  lip_skid #(
      .WIDTH($bits(ar_t)),
      .RESET_OUT(1'b1)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_accept),
      .in_ready (ar_skid_ready),
      .in_data  ({rd_ct.ar_addr, rd_ct.ar_len}),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arvalid = rst_n && ar_out_valid;
  assign m_axi_arid = ID_RD_CT;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen = ar_out.len;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;

  // Responses
  logic r_valid;
  logic resp_idle;
  logic err;

  assign m_axi_bready = rst_n;
  assign m_axi_rready = rst_n;

  lip_axi_resp #(
      .WR_TRACK_DEPTH    (WR_TRACK_DEPTH),
      .RD_TRACK_DEPTH    (RD_TRACK_DEPTH),
      .INGEST_OUTSTANDING(INGEST_OUTSTANDING)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_accept     (aw_grant),
      .wr_accept_addr(aw_in.addr),
      .wr_room       (wr_room),
      .rd_accept     (ar_accept),
      .rd_accept_addr(rd_ct.ar_addr),
      .rd_room       (rd_room),
      .bid           (m_axi_bid),
      .bresp         (m_axi_bresp),
      .bvalid        (m_axi_bvalid && rst_n),
      .rid           (m_axi_rid),
      .rdata         (m_axi_rdata),
      .rresp         (m_axi_rresp),
      .rlast         (m_axi_rlast),
      .rvalid        (m_axi_rvalid && rst_n),
      .b_valid       (src_b_valid),
      .b_resp        (src_b_resp),
      .r_valid       (r_valid),
      .r_data        (rd_ct.r_data),
      .r_last        (rd_ct.r_last),
      .r_resp        (rd_ct.r_resp),
      .err           (err),
      .err_write     (evt.axi_err_write),
      .err_resp      (evt.axi_err_resp),
      .err_addr      (evt.axi_err_addr),
      .idle          (resp_idle)
  );

  assign rd_ct.r_valid = rst_n && r_valid;
  assign evt.axi_err   = rst_n && err;

  // Every accepted burst counts as outstanding until its B or last R beat
  // arrives, which covers AW and AR still queued and W beats still owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= resp_idle && !aw_accept && !ar_accept;
    end
  end

endmodule
