// Formal harness for lip_axi: routing, W order, nothing lost and quiesce
module axi_formal
  import lip_pkg::*;
  import lip_axi_pkg::*;
#(
    // Cycles without a transfer while quiesced and answered
    parameter int QUIET_BOUND = 3,
    // The W data order, idle and quiesce checks, which PDR does not close
    parameter bit FULL = 1'b1
) (
    input logic clk,

    // Sources
    input logic [WR_SRC_COUNT-1:0] any_aw_valid,
    input logic [WR_SRC_COUNT-1:0][1:0] any_aw_addr_low,
    input axi_len_t [WR_SRC_COUNT-1:0] any_aw_len,
    input logic [WR_SRC_COUNT-1:0] any_w_valid,
    input logic [WR_SRC_COUNT-1:0] any_w_data_low,
    input logic [WR_SRC_COUNT-1:0] any_w_strb_low,
    input logic [WR_SRC_COUNT-1:0] any_w_last,
    input logic any_ar_valid,
    input logic [1:0] any_ar_addr_low,
    input axi_len_t any_ar_len,
    input logic any_quiesce,

    // Memory
    input logic any_awready,
    input logic any_wready,
    input logic any_arready,
    input axi_id_t any_bid,
    input resp_t any_bresp,
    input logic any_bvalid,
    input axi_id_t any_rid,
    input logic any_rdata_low,
    input resp_t any_rresp,
    input logic any_rlast,
    input logic any_rvalid,

    // Marks one W beat of one source as it is handed over
    input logic any_mark
);

  localparam int DEPTH = 2;

  // lip_axi never looks at data or addresses, so one data bit, one strobe
  // bit and two address bits are enough to tell a marked beat or burst from
  // every other one. The rest are held at zero.
  addr_t [WR_SRC_COUNT-1:0] any_aw_addr;
  beat_t [WR_SRC_COUNT-1:0] any_w_data;
  strb_t [WR_SRC_COUNT-1:0] any_w_strb;
  addr_t any_ar_addr;
  beat_t any_rdata;

  always_comb begin
    for (int s = 0; s < WR_SRC_COUNT; s++) begin
      any_aw_addr[s] = addr_t'(any_aw_addr_low[s]);
      any_w_data[s] = beat_t'(any_w_data_low[s]);
      any_w_strb[s] = strb_t'(any_w_strb_low[s]);
    end
    any_ar_addr = addr_t'(any_ar_addr_low);
    any_rdata = beat_t'(any_rdata_low);
  end
  localparam int REF_DEPTH = 4;

  // Reset in the first cycle only
  logic [1:0] age = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
  end

  assign rst_n = age != 2'd0;

  lip_wr_if wr[WR_SRC_COUNT] ();
  lip_rd_if rd ();
  lip_evt_if evt ();
  logic idle;

  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic arvalid;
  logic rready;

  lip_axi #(
      .W_ORDER_DEPTH(DEPTH),
      .WR_TRACK_DEPTH(DEPTH),
      .RD_TRACK_DEPTH(DEPTH),
      .INGEST_OUTSTANDING(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_ingest0(wr[SRC_INGEST0]),
      .wr_ingest1(wr[SRC_INGEST1]),
      .wr_ct(wr[SRC_CT]),
      .wr_out(wr[SRC_OUT]),
      .wr_dce(wr[SRC_DCE]),
      .rd_ct(rd),
      .evt(evt),
      .quiesce(any_quiesce),
      .idle(idle),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awlock(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awqos(),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(any_awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(any_wready),
      .m_axi_bid(any_bid),
      .m_axi_bresp(any_bresp),
      .m_axi_bvalid(any_bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(any_arready),
      .m_axi_rid(any_rid),
      .m_axi_rdata(any_rdata),
      .m_axi_rresp(any_rresp),
      .m_axi_rlast(any_rlast),
      .m_axi_rvalid(any_rvalid),
      .m_axi_rready(rready)
  );

  // Source ports as arrays
  logic [WR_SRC_COUNT-1:0] aw_ready;
  logic [WR_SRC_COUNT-1:0] w_ready;
  logic [WR_SRC_COUNT-1:0] b_valid;
  resp_t [WR_SRC_COUNT-1:0] b_resp;

  for (genvar s = 0; s < WR_SRC_COUNT; s++) begin : g_src
    assign wr[s].aw_valid = any_aw_valid[s];
    assign wr[s].aw_addr = any_aw_addr[s];
    assign wr[s].aw_len = any_aw_len[s];
    assign wr[s].w_valid = any_w_valid[s];
    assign wr[s].w_data = any_w_data[s];
    assign wr[s].w_strb = any_w_strb[s];
    assign wr[s].w_last = any_w_last[s];
    assign aw_ready[s] = wr[s].aw_ready;
    assign w_ready[s] = wr[s].w_ready;
    assign b_valid[s] = wr[s].b_valid;
    assign b_resp[s] = wr[s].b_resp;
  end

  assign rd.ar_valid = any_ar_valid;
  assign rd.ar_addr = any_ar_addr;
  assign rd.ar_len = any_ar_len;

  // Handshakes
  logic [WR_SRC_COUNT-1:0] src_aw;
  logic [WR_SRC_COUNT-1:0] src_w;
  logic src_ar;
  logic m_aw;
  logic m_w;
  logic m_w_end;
  logic m_ar;
  logic m_b;
  logic m_r;
  wr_src_t aw_src;

  assign src_aw = any_aw_valid & aw_ready;
  assign src_w = any_w_valid & w_ready;
  assign src_ar = rd.ar_valid && rd.ar_ready;
  assign m_aw = awvalid && any_awready;
  assign m_w = wvalid && any_wready;
  assign m_w_end = m_w && wlast;
  assign m_ar = arvalid && any_arready;
  assign m_b = any_bvalid && bready;
  assign m_r = any_rvalid && rready;

  always_comb begin
    aw_src = SRC_INGEST0;
    for (int s = 0; s < WR_SRC_COUNT; s++) if (src_aw[s]) aw_src = wr_src_t'(s);
  end

  // Accepted AWs in order, until they leave on m_axi
  typedef struct packed {
    wr_src_t  src;
    addr_t    addr;
    axi_len_t len;
  } aw_ref_t;

  aw_ref_t aw_fifo[REF_DEPTH];
  logic [2:0] aw_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
    end else begin
      for (int i = 0; i < REF_DEPTH - 1; i++) if (m_aw) aw_fifo[i] <= aw_fifo[i+1];
      if (src_aw != '0) begin
        aw_fifo[2'(aw_count - 3'(m_aw))] <=
            '{src: aw_src, addr: any_aw_addr[aw_src], len: any_aw_len[aw_src]};
      end
      aw_count <= aw_count + 3'(src_aw != '0) - 3'(m_aw);
    end
  end

  // Accepted bursts in order, until their last W beat leaves on m_axi
  typedef struct packed {
    wr_src_t  src;
    axi_len_t len;
  } w_ref_t;

  w_ref_t w_fifo[REF_DEPTH];
  logic [2:0] w_count;
  axi_len_t w_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_count <= '0;
      w_beat  <= '0;
    end else begin
      for (int i = 0; i < REF_DEPTH - 1; i++) if (m_w_end) w_fifo[i] <= w_fifo[i+1];
      if (src_aw != '0) begin
        w_fifo[2'(w_count - 3'(m_w_end))] <= '{src: aw_src, len: any_aw_len[aw_src]};
      end
      w_count <= w_count + 3'(src_aw != '0) - 3'(m_w_end);
      if (m_w) w_beat <= wlast ? '0 : w_beat + axi_len_t'(1);
    end
  end

  // Beats of each source handed over but not yet out, and the marked beat
  logic [WR_SRC_COUNT-1:0][2:0] in_flight;
  logic [WR_SRC_COUNT-1:0] out_from;
  logic marked;
  logic mark_done;
  wr_src_t mark_src;
  beat_t mark_data;
  strb_t mark_strb;
  logic [2:0] mark_ahead;
  logic mark_now;
  wr_src_t mark_pick;

  always_comb begin
    for (int s = 0; s < WR_SRC_COUNT; s++) out_from[s] = m_w && w_fifo[0].src == wr_src_t'(s);
    mark_pick = SRC_INGEST0;
    for (int s = 0; s < WR_SRC_COUNT; s++) if (src_w[s]) mark_pick = wr_src_t'(s);
  end

  assign mark_now = any_mark && !marked && src_w != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      marked <= 1'b0;
      mark_done <= 1'b0;
    end else begin
      for (int s = 0; s < WR_SRC_COUNT; s++) begin
        in_flight[s] <= in_flight[s] + 3'(src_w[s]) - 3'(out_from[s]);
      end
      if (mark_now) begin
        marked <= 1'b1;
        mark_src <= mark_pick;
        mark_data <= any_w_data[mark_pick];
        mark_strb <= any_w_strb[mark_pick];
        mark_ahead <= in_flight[mark_pick] - 3'(out_from[mark_pick]);
      end else if (marked && !mark_done && out_from[mark_src]) begin
        if (mark_ahead == '0) mark_done <= 1'b1;
        else mark_ahead <= mark_ahead - 3'd1;
      end
    end
  end

  // Memory side of the AXI4 rules. W bursts belong to AWs in order, and W
  // may run ahead of its AW. A B is returned only for a burst whose AW and
  // last W beat are both in, and R beats follow their AR in order.
  axi_id_t slave_aw[REF_DEPTH];
  logic [2:0] slave_aw_count;
  logic [2:0] early_w;
  logic [WR_SRC_COUNT-1:0][2:0] b_owed;
  axi_len_t slave_ar[REF_DEPTH];
  logic [2:0] slave_ar_count;
  axi_len_t r_beat;
  addr_t ar_fifo_addr[REF_DEPTH];
  axi_len_t ar_fifo_len[REF_DEPTH];
  logic [2:0] ar_count;

  always_ff @(posedge clk) begin
    logic aw_used;
    logic [WR_SRC_COUNT-1:0][2:0] owed_next;
    logic [2:0] queue_next;

    if (!rst_n) begin
      slave_aw_count <= '0;
      early_w <= '0;
      b_owed <= '0;
      slave_ar_count <= '0;
      r_beat <= '0;
      ar_count <= '0;
    end else begin
      aw_used = 1'b0;
      owed_next = b_owed;
      queue_next = slave_aw_count;

      if (m_b) owed_next[any_bid] = owed_next[any_bid] - 3'd1;

      if (m_w_end) begin
        if (slave_aw_count != '0) begin
          owed_next[slave_aw[0]] = owed_next[slave_aw[0]] + 3'd1;
          for (int i = 0; i < REF_DEPTH - 1; i++) slave_aw[i] <= slave_aw[i+1];
          queue_next = queue_next - 3'd1;
        end else if (m_aw) begin
          owed_next[awid] = owed_next[awid] + 3'd1;
          aw_used = 1'b1;
        end else begin
          early_w <= early_w + 3'd1;
        end
      end

      if (m_aw && !aw_used) begin
        if (early_w != '0) begin
          owed_next[awid] = owed_next[awid] + 3'd1;
          early_w <= early_w - 3'd1;
        end else begin
          slave_aw[2'(queue_next)] <= awid;
          queue_next = queue_next + 3'd1;
        end
      end

      b_owed <= owed_next;
      slave_aw_count <= queue_next;

      // Reads
      for (int i = 0; i < REF_DEPTH - 1; i++) if (m_r && any_rlast) slave_ar[i] <= slave_ar[i+1];
      if (m_ar) slave_ar[2'(slave_ar_count - 3'(m_r && any_rlast))] <= arlen;
      slave_ar_count <= slave_ar_count + 3'(m_ar) - 3'(m_r && any_rlast);
      if (m_r) r_beat <= any_rlast ? '0 : r_beat + axi_len_t'(1);

      for (int i = 0; i < REF_DEPTH - 1; i++) begin
        if (m_ar) begin
          ar_fifo_addr[i] <= ar_fifo_addr[i+1];
          ar_fifo_len[i]  <= ar_fifo_len[i+1];
        end
      end
      if (src_ar) begin
        ar_fifo_addr[2'(ar_count-3'(m_ar))] <= rd.ar_addr;
        ar_fifo_len[2'(ar_count-3'(m_ar))]  <= rd.ar_len;
      end
      ar_count <= ar_count + 3'(src_ar) - 3'(m_ar);
    end
  end

  // Responses seen on m_axi in the previous cycle
  logic b_prev;
  axi_id_t bid_prev;
  resp_t bresp_prev;
  logic r_prev;
  beat_t rdata_prev;
  resp_t rresp_prev;
  logic rlast_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_prev <= 1'b0;
      r_prev <= 1'b0;
    end else begin
      b_prev <= m_b;
      r_prev <= m_r;
    end
    bid_prev <= any_bid;
    bresp_prev <= any_bresp;
    rdata_prev <= any_rdata;
    rresp_prev <= any_rresp;
    rlast_prev <= any_rlast;
  end

  // Quiesce progress. While QUIESCE is set and the environment answers at
  // once, a transfer on m_axi must follow within the bound until idle.
  logic answered;
  logic owes_b;
  logic [3:0] quiet;

  assign owes_b = b_owed != '0;
  assign answered = any_quiesce && any_awready && any_wready && any_arready &&
      any_w_valid == '1 && (any_bvalid || !owes_b) && (any_rvalid || slave_ar_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) quiet <= '0;
    else if (!answered || idle || m_aw || m_w || m_ar || m_b || m_r) quiet <= '0;
    else if (quiet != 4'hf) quiet <= quiet + 4'd1;
  end

  // Environment
  always_comb begin
    if (rst_n) begin
      if (any_bvalid) begin
        assume (any_bid < axi_id_t'(WR_SRC_COUNT));
        assume (b_owed[any_bid] != '0);
      end
      if (any_rvalid) begin
        assume (slave_ar_count != '0);
        assume (any_rid == ID_RD_CT);
        assume (any_rlast == (r_beat == slave_ar[0]));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && age == 2'd3) begin
      // Reference queues stay within their depth
      assert (aw_count <= 3'd2);
      assert (w_count <= 3'(REF_DEPTH));
      assert (ar_count <= 3'd2);
      assert (slave_ar_count <= 3'(DEPTH));
      if (FULL) begin
        assert (slave_aw_count <= 3'(REF_DEPTH));
        assert (early_w <= 3'd3);
      end
      assert ($countones(src_aw) <= 1);

      // AW and AR leave in acceptance order with the issuer's ID
      if (awvalid) begin
        assert (aw_count != '0);
        assert (awid == source_id(aw_fifo[0].src));
        assert (awaddr == aw_fifo[0].addr);
        assert (awlen == aw_fifo[0].len);
      end
      if (arvalid) begin
        assert (ar_count != '0);
        assert (arid == ID_RD_CT);
        assert (araddr == ar_fifo_addr[0]);
        assert (arlen == ar_fifo_len[0]);
      end

      // W bursts in AW order, each of its own length, and every beat of a
      // source out in the order it was handed over
      if (wvalid) begin
        assert (w_count != '0);
        if (FULL) assert (wlast == (w_beat == w_fifo[0].len));
      end
      for (int s = 0; s < WR_SRC_COUNT; s++) begin
        if (src_w[s]) assert (w_count != '0);
        assert (in_flight[s] <= 3'd2);
        if (out_from[s]) assert (in_flight[s] != '0 || src_w[s]);
      end
      // The marked beat sits in the output skid buffer, first when nothing
      // of another burst is ahead of it
      if (FULL && marked && !mark_done) begin
        assert (dut.u_wdata.u_skid.out_valid);
        if (mark_ahead == '0 && w_fifo[0].src == mark_src) begin
          assert (dut.u_wdata.u_skid.out_data[AXI_DATA_W+AXI_STRB_W:1] == {mark_data, mark_strb});
        end else begin
          assert (dut.u_wdata.u_skid.skid_valid);
          assert (dut.u_wdata.u_skid.skid_data[AXI_DATA_W+AXI_STRB_W:1] == {mark_data, mark_strb});
        end
      end
      assert (32'(dut.u_wdata.u_skid.out_valid) + 32'(dut.u_wdata.u_skid.skid_valid) ==
              32'(in_flight[0]) + 32'(in_flight[1]) + 32'(in_flight[2]) + 32'(in_flight[3]) +
              32'(in_flight[4]));
      if (FULL && marked && !mark_done && out_from[mark_src] && mark_ahead == '0) begin
        assert (wdata == mark_data);
        assert (wstrb == mark_strb);
      end

      // B and R beats reach their issuer in the next cycle
      for (int s = 0; s < WR_SRC_COUNT; s++) begin
        assert (b_valid[s] == (b_prev && bid_prev == source_id(wr_src_t'(s))));
        if (b_valid[s]) assert (b_resp[s] == bresp_prev);
      end
      assert (rd.r_valid == r_prev);
      if (rd.r_valid) begin
        assert (rd.r_data == rdata_prev);
        assert (rd.r_last == rlast_prev);
        assert (rd.r_resp == rresp_prev);
      end
      assert (bready && rready);

      // No new request while quiesced, idle only with nothing owed, and
      // progress while answered
      if (any_quiesce) assert (src_aw == '0 && !src_ar);
      if (FULL && idle) begin
        assert (aw_count == '0 && w_count == '0 && ar_count == '0);
        assert (slave_ar_count == '0 && !owes_b && in_flight == '0);
      end
      if (FULL) assert (quiet <= 4'(QUIET_BOUND));
    end
  end

endmodule
