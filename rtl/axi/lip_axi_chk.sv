`ifndef SYNTHESIS
// Protocol and bookkeeping rules of lip_axi
module lip_axi_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic quiesce,

    // Master port
    input logic     m_axi_awvalid,
    input logic     m_axi_awready,
    input axi_id_t  m_axi_awid,
    input addr_t    m_axi_awaddr,
    input axi_len_t m_axi_awlen,
    input logic     m_axi_wvalid,
    input logic     m_axi_wready,
    input beat_t    m_axi_wdata,
    input strb_t    m_axi_wstrb,
    input logic     m_axi_wlast,
    input logic     m_axi_bvalid,
    input logic     m_axi_bready,
    input axi_id_t  m_axi_bid,
    input resp_t    m_axi_bresp,
    input logic     m_axi_arvalid,
    input logic     m_axi_arready,
    input axi_id_t  m_axi_arid,
    input addr_t    m_axi_araddr,
    input axi_len_t m_axi_arlen,
    input logic     m_axi_rvalid,
    input logic     m_axi_rready,
    input axi_id_t  m_axi_rid,
    input resp_t    m_axi_rresp,
    input logic     m_axi_rlast,

    // Sources
    input logic     [WR_SRC_COUNT-1:0] src_aw_valid,
    input logic     [WR_SRC_COUNT-1:0] src_aw_ready,
    input addr_t    [WR_SRC_COUNT-1:0] src_aw_addr,
    input axi_len_t [WR_SRC_COUNT-1:0] src_aw_len,
    input logic     [WR_SRC_COUNT-1:0] src_w_ready,
    input logic     [WR_SRC_COUNT-1:0] src_w_last,
    input logic                        src_ar_valid,
    input logic                        src_ar_ready,
    input addr_t                       src_ar_addr,
    input axi_len_t                    src_ar_len,

    // Write data order
    input logic    w_take,
    input logic    w_take_last,
    input wr_src_t w_take_src,

    // Outstanding bookkeeping
    input logic [     WR_SRC_COUNT-1:0] wr_pop,
    input logic [     WR_SRC_COUNT-1:0] wr_quiet,
    input logic [WR_SRC_COUNT-1:SRC_CT] wr_head_valid,
    input logic                         rd_done,
    input logic                         rd_pop,
    input logic                         rd_quiet,
    input logic                         rd_head_valid
);

  function automatic logic crosses_page(addr_t addr, axi_len_t len);
    addr_t last_byte;
    last_byte = (addr & ~(addr_t'(BEAT_BYTES) - 1'b1)) + addr_t'(len) * addr_t'(BEAT_BYTES) +
        addr_t'(BEAT_BYTES) - 1'b1;
    return (last_byte / addr_t'(PAGE_BYTES)) != (addr / addr_t'(PAGE_BYTES));
  endfunction

  // Handshake stability on every channel
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("%m: AW changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("%m: W changed before wready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("%m: AR changed before arready");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else $error("%m: B changed before bready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rresp, m_axi_rlast}
  ))
  else $error("%m: R changed before rready");

  a_ready_always :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready && m_axi_rready)
  else $error("%m: bready or rready low outside reset");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
      !m_axi_bready && !m_axi_rready && (src_aw_ready == '0) && (src_w_ready == '0) &&
      !src_ar_ready)
  else $error("%m: handshake output high in reset");

  // Known response IDs
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bid <= ID_WR_DCE)
  else $error("%m: B with unknown ID %0d", m_axi_bid);

  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rid == ID_RD_CT)
  else $error("%m: R with unknown ID %0d", m_axi_rid);

  // No burst crosses a 4 KB page
  for (genvar s = 0; s < WR_SRC_COUNT; s++) begin : g_src
    a_src_page :
    assert property (@(posedge clk) disable iff (!rst_n) src_aw_valid[s] |-> !crosses_page(
        src_aw_addr[s], src_aw_len[s]
    ))
    else
      $error("%m: source %0d burst at %h len %0d crosses 4 KB", s, src_aw_addr[s], src_aw_len[s]);
  end

  a_src_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) src_ar_valid |-> !crosses_page(
      src_ar_addr, src_ar_len
  ))
  else $error("%m: read at %h len %0d crosses 4 KB", src_ar_addr, src_ar_len);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !crosses_page(
      m_axi_awaddr, m_axi_awlen
  ))
  else $error("%m: AW crosses 4 KB");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !crosses_page(
      m_axi_araddr, m_axi_arlen
  ))
  else $error("%m: AR crosses 4 KB");

  // Source wlast agrees with the beat count
  a_src_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> src_w_last[w_take_src] == w_take_last)
  else $error("%m: source %0d w_last does not match its aw_len", w_take_src);

  // QUIESCE blocks new requests
  a_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce |-> (src_aw_ready == '0) && !src_ar_ready)
  else $error("%m: request accepted under QUIESCE");

  // W beat count per burst equals awlen + 1. W may run ahead of its AW, so
  // lengths of both sides are queued and compared in order.
  int unsigned aw_beats[$];
  int unsigned w_beats[$];
  int unsigned w_count;
  logic w_len_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats.delete();
      w_beats.delete();
      w_count   <= 0;
      w_len_bad <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_beats.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_beats.push_back(w_count + 1);
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      w_len_bad <= w_count > 256;
      if (aw_beats.size() != 0 && w_beats.size() != 0) begin
        w_len_bad <= aw_beats[0] != w_beats[0];
        void'(aw_beats.pop_front());
        void'(w_beats.pop_front());
      end
    end
  end

  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !w_len_bad)
  else $error("%m: W burst length differs from awlen + 1");

  // Outstanding counts never underflow, and a tracker has its head when a
  // response needs it
  for (genvar s = 0; s < WR_SRC_COUNT; s++) begin : g_count
    a_wr_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) wr_pop[s] |-> !wr_quiet[s])
    else $error("%m: B for source %0d with nothing outstanding", s);

    if (s != SRC_INGEST0 && s != SRC_INGEST1) begin : g_track
      a_wr_head :
      assert property (@(posedge clk) disable iff (!rst_n) wr_pop[s] |-> wr_head_valid[s])
      else $error("%m: write tracker %0d head missing", s);
    end
  end

  a_rd_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> !rd_quiet)
  else $error("%m: R with nothing outstanding");

  a_rd_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> rd_head_valid)
  else $error("%m: read tracker head missing");

  // Write sources that meet in one cycle. The top-level tests read these
  // counts to show that an ingest burst and a pass burst were both waiting,
  // also with a read error response on R, and that no pass burst was taken
  // while an ingest burst waited.
  logic ingest_waiting;
  logic pass_waiting;
  logic pass_taken;
  logic read_error;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned ingest_meets_pass;
  int unsigned ingest_meets_pass_read_error;
  int unsigned pass_taken_over_ingest;
  // verilator lint_on UNUSEDSIGNAL

  assign ingest_waiting = src_aw_valid[SRC_INGEST0] || src_aw_valid[SRC_INGEST1];
  assign pass_waiting = src_aw_valid[SRC_CT] || src_aw_valid[SRC_OUT];
  assign pass_taken = (src_aw_valid[SRC_CT] && src_aw_ready[SRC_CT]) ||
      (src_aw_valid[SRC_OUT] && src_aw_ready[SRC_OUT]) ||
      (src_aw_valid[SRC_DCE] && src_aw_ready[SRC_DCE]);
  assign read_error = m_axi_rvalid && m_axi_rready && m_axi_rresp[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingest_meets_pass <= 0;
      ingest_meets_pass_read_error <= 0;
      pass_taken_over_ingest <= 0;
    end
    if (rst_n && ingest_waiting && pass_waiting) begin
      ingest_meets_pass <= ingest_meets_pass + 1;
      if (read_error) ingest_meets_pass_read_error <= ingest_meets_pass_read_error + 1;
    end
    if (rst_n && ingest_waiting && pass_taken) pass_taken_over_ingest <= pass_taken_over_ingest + 1;
  end

  c_ingest_meets_pass :
  cover property (@(posedge clk) disable iff (!rst_n) ingest_waiting && pass_waiting);

  c_ingest_meets_pass_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingest_waiting && pass_waiting && read_error);

endmodule
`endif
