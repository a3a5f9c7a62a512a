// lip_axi with five write sources, the read source and an AXI slave model
// with random latency, backpressure and error responses. Every expected
// value comes from the burst plans and from the responses the slave chose.
`include "dv/unit/common/tb_watchdog.svh"

module tb_axi;
  import lip_pkg::*;

  localparam int SRC = WR_SRC_COUNT;
  localparam int TIMEOUT = 400000;
  localparam int MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic quiesce = 1'b0;
  logic idle;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR @%0d: %s", cycle, message);
    if (errors == MAX_REPORTS) $display("further errors not shown");
  endtask

  // Device under test
  lip_wr_if wr_if[SRC] ();
  lip_rd_if rd_if ();
  lip_evt_if evt ();

  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = '0;
  logic [255:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;

  lip_axi u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_ingest0   (wr_if[SRC_INGEST0]),
      .wr_ingest1   (wr_if[SRC_INGEST1]),
      .wr_ct        (wr_if[SRC_CT]),
      .wr_out       (wr_if[SRC_OUT]),
      .wr_dce       (wr_if[SRC_DCE]),
      .rd_ct        (rd_if),
      .evt          (evt),
      .quiesce      (quiesce),
      .idle         (idle),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Knobs, changed by the phases
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int ar_ready_pct = 70;
  int b_latency_min = 1;
  int b_latency_max = 40;
  int r_latency_min = 1;
  int r_latency_max = 60;
  int r_gap_pct = 20;
  int wr_error_pct = 3;
  int rd_error_pct = 3;
  int aw_gap_max[SRC] = '{default: 8};
  int w_gap_pct[SRC] = '{default: 20};
  int ar_gap_max = 4;

  // Payloads are a function of source, burst and beat, or of the address
  function automatic int unsigned mix(int unsigned x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic beat_t write_data(int src, int burst, int beat);
    beat_t data;
    int unsigned x = mix(32'h9E37_79B9 ^ (src << 28) ^ (burst << 8) ^ beat);
    for (int i = 0; i < 8; i++) begin
      x = mix(x + i);
      data[i*32+:32] = x;
    end
    data[31:0] = {4'(src), 16'(burst), 12'(beat)};
    return data;
  endfunction

  function automatic strb_t write_strb(int src, int burst, int beat);
    int unsigned x = mix(32'h7F4A_7C15 ^ (src << 24) ^ (burst << 8) ^ beat);
    return (x[3:0] == 0) ? strb_t'(mix(x)) : '1;
  endfunction

  function automatic beat_t read_data(addr_t addr);
    beat_t data;
    int unsigned x = mix(addr[31:0] ^ 32'h5851_F42D ^ (32'(addr[39:32]) << 20));
    for (int i = 0; i < 8; i++) begin
      x = mix(x + i);
      data[i*32+:32] = x;
    end
    return data;
  endfunction

  // Burst plans. Each source writes its own region, and no burst crosses
  // 4 KB.
  addr_t plan_addr[SRC][$];
  axi_len_t plan_len[SRC][$];
  addr_t read_addr[$];
  axi_len_t read_len[$];

  function automatic axi_len_t random_len(int long_pct);
    int pick = $urandom_range(0, 99);
    if (pick < long_pct) return axi_len_t'($urandom_range(16, 127));
    if (pick < 75) return axi_len_t'($urandom_range(0, 3));
    return axi_len_t'($urandom_range(4, 15));
  endfunction

  function automatic addr_t random_addr(addr_t base, axi_len_t len);
    int first_beat = $urandom_range(0, PAGE_BYTES / BEAT_BYTES - 1 - int'(len));
    return base + addr_t'($urandom_range(0, 4095)) * PAGE_BYTES + addr_t'(first_beat * BEAT_BYTES);
  endfunction

  task automatic plan_writes(int src, int count, int long_pct);
    for (int i = 0; i < count; i++) begin
      axi_len_t len = random_len(long_pct);
      plan_len[src].push_back(len);
      plan_addr[src].push_back(random_addr(addr_t'(src + 1) << 32, len));
    end
  endtask

  task automatic plan_reads(int count, int long_pct);
    for (int i = 0; i < count; i++) begin
      axi_len_t len = random_len(long_pct);
      read_len.push_back(len);
      read_addr.push_back(random_addr(addr_t'(8) << 32, len));
    end
  endtask

  // Source-side progress
  int aw_sent[SRC];
  int w_burst[SRC];
  int w_beat[SRC];
  int b_seen[SRC];
  resp_t expect_b[SRC][$];
  int ar_sent = 0;
  int r_burst = 0;
  int r_beat = 0;
  resp_t expect_r[$];

  // Source handshakes as vectors, for the monitors
  logic [SRC-1:0] src_aw_valid;
  logic [SRC-1:0] src_aw_ready;
  logic [SRC-1:0] src_w_ready;
  logic [SRC-1:0] src_b_valid;

  // Write sources
  for (genvar s = 0; s < SRC; s++) begin : g_src
    int aw_wait = 0;

    assign src_aw_valid[s] = wr_if[s].aw_valid;
    assign src_aw_ready[s] = wr_if[s].aw_ready;
    assign src_w_ready[s]  = wr_if[s].w_ready;
    assign src_b_valid[s]  = wr_if[s].b_valid;

    initial begin
      aw_sent[s] = 0;
      w_burst[s] = 0;
      w_beat[s] = 0;
      b_seen[s] = 0;
      wr_if[s].aw_valid = 1'b0;
      wr_if[s].aw_addr = '0;
      wr_if[s].aw_len = '0;
      wr_if[s].w_valid = 1'b0;
      wr_if[s].w_data = '0;
      wr_if[s].w_strb = '0;
      wr_if[s].w_last = 1'b0;
    end

    // AW, valid held until taken
    always @(posedge clk) begin
      if (wr_if[s].aw_valid && wr_if[s].aw_ready) begin
        aw_sent[s]++;
        aw_wait = $urandom_range(0, aw_gap_max[s]);
      end else if (!wr_if[s].aw_valid && aw_wait > 0) begin
        aw_wait--;
      end
      if (!(wr_if[s].aw_valid && !wr_if[s].aw_ready)) begin
        if (aw_wait == 0 && aw_sent[s] < plan_addr[s].size()) begin
          wr_if[s].aw_valid <= 1'b1;
          wr_if[s].aw_addr  <= plan_addr[s][aw_sent[s]];
          wr_if[s].aw_len   <= plan_len[s][aw_sent[s]];
        end else begin
          wr_if[s].aw_valid <= 1'b0;
        end
      end
    end

    // W, beats offered whether or not the AW has been taken
    always @(posedge clk) begin
      if (wr_if[s].w_valid && wr_if[s].w_ready) begin
        if (w_beat[s] == int'(plan_len[s][w_burst[s]])) begin
          w_burst[s]++;
          w_beat[s] = 0;
        end else begin
          w_beat[s]++;
        end
      end
      if (!(wr_if[s].w_valid && !wr_if[s].w_ready)) begin
        if (w_burst[s] < plan_addr[s].size() && $urandom_range(1, 100) > w_gap_pct[s]) begin
          wr_if[s].w_valid <= 1'b1;
          wr_if[s].w_data  <= write_data(s, w_burst[s], w_beat[s]);
          wr_if[s].w_strb  <= write_strb(s, w_burst[s], w_beat[s]);
          wr_if[s].w_last  <= w_beat[s] == int'(plan_len[s][w_burst[s]]);
        end else begin
          wr_if[s].w_valid <= 1'b0;
        end
      end
    end

    // B, in the order of the source's bursts, with the response the slave
    // chose
    always @(posedge clk) begin
      if (wr_if[s].b_valid) begin
        checks++;
        if (b_seen[s] >= aw_sent[s]) begin
          fail($sformatf("source %0d: B with no burst outstanding", s));
        end else if (expect_b[s].size() == 0) begin
          fail($sformatf("source %0d: B before the slave answered", s));
        end else begin
          if (wr_if[s].b_resp != expect_b[s][0]) begin
            fail($sformatf(
                 "source %0d burst %0d: bresp %0d, slave sent %0d",
                 s,
                 b_seen[s],
                 wr_if[s].b_resp,
                 expect_b[s][0]
                 ));
          end
          if (s != SRC_INGEST0 && s != SRC_INGEST1 && wr_if[s].b_resp != RESP_OKAY &&
              !(evt.axi_err && evt.axi_err_write)) begin
            fail($sformatf("source %0d burst %0d: failed B without its error event", s, b_seen[s]));
          end
          if ((s == SRC_INGEST0 || s == SRC_INGEST1) && evt.axi_err && evt.axi_err_write &&
              expect_wr_event.size() == 0) begin
            fail($sformatf("ingest %0d error reported as a processing error", s));
          end
          void'(expect_b[s].pop_front());
        end
        b_seen[s]++;
      end
    end
  end

  // Read source
  int ar_wait = 0;

  initial begin
    rd_if.ar_valid = 1'b0;
    rd_if.ar_addr  = '0;
    rd_if.ar_len   = '0;
  end

  always @(posedge clk) begin
    if (rd_if.ar_valid && rd_if.ar_ready) begin
      ar_sent++;
      ar_wait = $urandom_range(0, ar_gap_max);
    end else if (!rd_if.ar_valid && ar_wait > 0) begin
      ar_wait--;
    end
    if (!(rd_if.ar_valid && !rd_if.ar_ready)) begin
      if (ar_wait == 0 && ar_sent < read_addr.size()) begin
        rd_if.ar_valid <= 1'b1;
        rd_if.ar_addr  <= read_addr[ar_sent];
        rd_if.ar_len   <= read_len[ar_sent];
      end else begin
        rd_if.ar_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_if.r_valid) begin
      checks++;
      if (r_burst >= ar_sent) begin
        fail("R with no read outstanding");
      end else begin
        if (rd_if.r_data != read_data(read_addr[r_burst] + addr_t'(r_beat * BEAT_BYTES))) begin
          fail($sformatf("read %0d beat %0d: wrong data", r_burst, r_beat));
        end
        if (rd_if.r_last != (r_beat == int'(read_len[r_burst]))) begin
          fail($sformatf("read %0d beat %0d: r_last %0d", r_burst, r_beat, rd_if.r_last));
        end
        if (expect_r.size() == 0) begin
          fail("R beat the slave did not send");
        end else begin
          if (rd_if.r_resp != expect_r[0]) begin
            fail($sformatf(
                 "read %0d beat %0d: rresp %0d, slave sent %0d",
                 r_burst,
                 r_beat,
                 rd_if.r_resp,
                 expect_r[0]
                 ));
          end
          if (rd_if.r_resp != RESP_OKAY && !evt.axi_err) begin
            fail($sformatf("read %0d beat %0d: failed R without an error event", r_burst, r_beat));
          end
          void'(expect_r.pop_front());
        end
        if (rd_if.r_last) begin
          r_burst++;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
    end
  end

  // Slave model
  typedef struct {
    int src;
    int burst;
    addr_t addr;
    axi_len_t len;
  } aw_rec_t;

  typedef struct {
    beat_t data;
    strb_t strb;
    logic  last;
  } w_rec_t;

  typedef struct {
    int ready_cycle;
    resp_t resp;
    addr_t addr;
    int src;
  } b_rec_t;

  typedef struct {
    int ready_cycle;
    addr_t addr;
    axi_len_t len;
  } ar_rec_t;

  typedef struct {
    logic  write;
    resp_t resp;
    addr_t addr;
  } event_rec_t;

  aw_rec_t aw_q[$];
  w_rec_t w_q[$];
  b_rec_t b_q[16][$];
  int b_last_ready[16] = '{default: 0};
  ar_rec_t ar_q[$];
  int slave_aw_count[SRC] = '{default: 0};
  int slave_ar_count = 0;
  int slave_w_beat = 0;
  b_rec_t b_current;
  int r_current_beat = 0;
  int r_error_beat = -1;
  logic r_error_all = 1'b0;
  int events_merged = 0;
  event_rec_t expect_wr_event[$];
  event_rec_t expect_rd_event[$];
  int slave_bursts = 0;
  int slave_beats = 0;
  int w_ahead_beats = 0;
  int wr_errors_sent = 0;
  int rd_errors_sent = 0;

  function automatic int source_of(axi_id_t id);
    case (id)
      ID_WR_INGEST0: return SRC_INGEST0;
      ID_WR_INGEST1: return SRC_INGEST1;
      ID_WR_CT: return SRC_CT;
      ID_WR_OUT: return SRC_OUT;
      ID_WR_DCE: return SRC_DCE;
      default: return -1;
    endcase
  endfunction

  function automatic resp_t error_resp();
    return ($urandom_range(0, 1) != 0) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  always @(posedge clk) begin
    // AW
    if (m_axi_awvalid && m_axi_awready) begin
      automatic int src = source_of(m_axi_awid);
      checks++;
      if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awlock || m_axi_awcache != 4'b0011 ||
          m_axi_awprot != '0 || m_axi_awqos != '0) begin
        fail("AW attributes");
      end
      if (src < 0) begin
        fail($sformatf("AW with unknown ID %0d", m_axi_awid));
      end else if (slave_aw_count[src] >= plan_addr[src].size()) begin
        fail($sformatf("AW for source %0d beyond its plan", src));
      end else begin
        if (m_axi_awaddr != plan_addr[src][slave_aw_count[src]] ||
            m_axi_awlen != plan_len[src][slave_aw_count[src]]) begin
          fail($sformatf(
               "source %0d burst %0d: AW %h len %0d, planned %h len %0d",
               src,
               slave_aw_count[src],
               m_axi_awaddr,
               m_axi_awlen,
               plan_addr[src][slave_aw_count[src]],
               plan_len[src][slave_aw_count[src]]
               ));
        end
        aw_q.push_back('{src: src, burst: slave_aw_count[src], addr: m_axi_awaddr,
                       len: m_axi_awlen});
        slave_aw_count[src]++;
      end
    end

    // W, matched to AWs in order. Beats may arrive before their AW.
    if (m_axi_wvalid && m_axi_wready) begin
      w_q.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
      if (aw_q.size() == 0) w_ahead_beats++;
    end
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      automatic aw_rec_t head = aw_q[0];
      automatic w_rec_t  beat = w_q.pop_front();
      if (beat.data != write_data(
              head.src, head.burst, slave_w_beat
          ) || beat.strb != write_strb(
              head.src, head.burst, slave_w_beat
          )) begin
        fail($sformatf(
             "source %0d burst %0d beat %0d at %h: wrong data or strobe (beat tag %h)",
             head.src,
             head.burst,
             slave_w_beat,
             head.addr + addr_t'(slave_w_beat * BEAT_BYTES),
             beat.data[31:0]
             ));
      end
      if (beat.last != (slave_w_beat == int'(head.len))) begin
        fail($sformatf(
             "source %0d burst %0d beat %0d: wlast %0d",
             head.src,
             head.burst,
             slave_w_beat,
             beat.last
             ));
      end
      slave_beats++;
      if (slave_w_beat == int'(head.len)) begin
        automatic b_rec_t  b;
        automatic axi_id_t id;
        case (head.src)
          SRC_INGEST0: id = ID_WR_INGEST0;
          SRC_INGEST1: id = ID_WR_INGEST1;
          SRC_CT: id = ID_WR_CT;
          SRC_OUT: id = ID_WR_OUT;
          default: id = ID_WR_DCE;
        endcase
        b.src = head.src;
        b.addr = head.addr;
        b.resp = ($urandom_range(1, 100) <= wr_error_pct) ? error_resp() : RESP_OKAY;
        b.ready_cycle = cycle + $urandom_range(b_latency_min, b_latency_max);
        if (b.ready_cycle < b_last_ready[id]) b.ready_cycle = b_last_ready[id];
        b_last_ready[id] = b.ready_cycle;
        b_q[id].push_back(b);
        expect_b[head.src].push_back(b.resp);
        void'(aw_q.pop_front());
        slave_w_beat = 0;
        slave_bursts++;
      end else begin
        slave_w_beat++;
      end
    end

    // Error events: every failed processing write and every failed read
    // beat, except that a write and a read failing in the same cycle report
    // only the write
    if (m_axi_bvalid && m_axi_bready && b_current.resp != RESP_OKAY) wr_errors_sent++;
    if (m_axi_rvalid && m_axi_rready && m_axi_rresp != RESP_OKAY) rd_errors_sent++;
    if (m_axi_bvalid && m_axi_bready && b_current.resp != RESP_OKAY &&
        b_current.src != SRC_INGEST0 && b_current.src != SRC_INGEST1) begin
      expect_wr_event.push_back('{write: 1'b1, resp: b_current.resp, addr: b_current.addr});
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp != RESP_OKAY) events_merged++;
    end else if (m_axi_rvalid && m_axi_rready && m_axi_rresp != RESP_OKAY) begin
      expect_rd_event.push_back('{write: 1'b0, resp: m_axi_rresp, addr: ar_q[0].addr});
    end

    // B, any ID whose head is due, in order within an ID
    if (!m_axi_bvalid || m_axi_bready) begin
      automatic int due[$];
      for (int id = 0; id < 16; id++) begin
        if (b_q[id].size() != 0 && b_q[id][0].ready_cycle <= cycle) due.push_back(id);
      end
      if (due.size() != 0) begin
        automatic int id = due[$urandom_range(0, due.size()-1)];
        b_current = b_q[id].pop_front();
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= axi_id_t'(id);
        m_axi_bresp <= b_current.resp;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end

    // AR
    if (m_axi_arvalid && m_axi_arready) begin
      checks++;
      if (m_axi_arid != ID_RD_CT || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01 ||
          m_axi_arlock || m_axi_arcache != 4'b0011 || m_axi_arprot != '0 || m_axi_arqos != '0) begin
        fail("AR attributes");
      end
      if (slave_ar_count >= read_addr.size()) begin
        fail("AR beyond the read plan");
      end else if (m_axi_araddr != read_addr[slave_ar_count] ||
                   m_axi_arlen != read_len[slave_ar_count]) begin
        fail($sformatf(
             "read %0d: AR %h len %0d, planned %h len %0d",
             slave_ar_count,
             m_axi_araddr,
             m_axi_arlen,
             read_addr[slave_ar_count],
             read_len[slave_ar_count]
             ));
      end
      ar_q.push_back('{ready_cycle: cycle + $urandom_range(r_latency_min, r_latency_max),
                     addr: m_axi_araddr, len: m_axi_arlen});
      slave_ar_count++;
    end

    // R, in order, with gaps. An error burst fails one beat or all of them.
    if (m_axi_rvalid && m_axi_rready) begin
      expect_r.push_back(m_axi_rresp);
      if (m_axi_rlast) begin
        void'(ar_q.pop_front());
        r_current_beat = 0;
      end else begin
        r_current_beat++;
      end
    end
    if (!m_axi_rvalid || m_axi_rready) begin
      if (ar_q.size() != 0 && ar_q[0].ready_cycle <= cycle && $urandom_range(
              1, 100
          ) > r_gap_pct) begin
        if (r_current_beat == 0) begin
          r_error_beat = ($urandom_range(1, 100) <= rd_error_pct) ?
              $urandom_range(0, int'(ar_q[0].len)) : -1;
          r_error_all = $urandom_range(0, 3) == 0;
        end
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= ID_RD_CT;
        m_axi_rdata <= read_data(ar_q[0].addr + addr_t'(r_current_beat * BEAT_BYTES));
        m_axi_rlast <= r_current_beat == int'(ar_q[0].len);
        m_axi_rresp <= (r_error_beat >= 0 && (r_error_all || r_current_beat == r_error_beat)) ?
            ((r_current_beat % 2 == 0) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY;
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end

    m_axi_awready <= $urandom_range(1, 100) <= aw_ready_pct;
    m_axi_wready  <= $urandom_range(1, 100) <= w_ready_pct;
    m_axi_arready <= $urandom_range(1, 100) <= ar_ready_pct;
  end

  // Error events, in response order for each direction. An event must be
  // out by the cycle its B or R reaches the source, so it is compared in
  // that same cycle.
  int events_seen = 0;

  always @(posedge clk) begin
    if (evt.axi_err) begin
      automatic
      event_rec_t
      got = '{write: evt.axi_err_write, resp: evt.axi_err_resp, addr: evt.axi_err_addr};
      events_seen++;
      if (got.write && expect_wr_event.size() != 0 && expect_wr_event[0] == got) begin
        void'(expect_wr_event.pop_front());
      end else if (!got.write && expect_rd_event.size() != 0 && expect_rd_event[0] == got) begin
        void'(expect_rd_event.pop_front());
      end else begin
        fail($sformatf(
             "error event write %0d resp %0d addr %h matches no response",
             got.write,
             got.resp,
             got.addr
             ));
      end
    end
    if (rst_n && (expect_wr_event.size() > 1 || expect_rd_event.size() > 1)) begin
      fail("error event later than its response");
    end
  end

  // Arbitration: ingest first, round robin inside each group
  int last_ingest = SRC_INGEST1;
  int last_proc = SRC_DCE;
  int ingest_grants = 0;
  int proc_grants = 0;
  int proc_grants_contended = 0;

  always @(posedge clk) begin
    logic [SRC-1:0] valid;
    logic [SRC-1:0] taken;
    valid = src_aw_valid;
    taken = src_aw_valid & src_aw_ready;
    if ($countones(taken) > 1) fail("two AWs accepted in one cycle");
    if (taken[SRC_INGEST0] || taken[SRC_INGEST1]) begin
      automatic int granted = taken[SRC_INGEST0] ? SRC_INGEST0 : SRC_INGEST1;
      if (valid[SRC_INGEST0] && valid[SRC_INGEST1] && granted == last_ingest) begin
        fail("ingest round robin");
      end
      last_ingest = granted;
      ingest_grants++;
    end
    if (taken[SRC_DCE:SRC_CT] != '0) begin
      automatic int granted = SRC_CT;
      automatic int want = -1;
      for (int s = SRC_CT; s <= SRC_DCE; s++) if (taken[s]) granted = s;
      if (valid[SRC_INGEST0] || valid[SRC_INGEST1]) fail("processing write won over ingest");
      for (int step = 1; step <= 3 && want < 0; step++) begin
        automatic int candidate = SRC_CT + (last_proc - SRC_CT + step) % 3;
        if (valid[candidate]) want = candidate;
      end
      if ($countones(valid[SRC_DCE:SRC_CT]) > 1) proc_grants_contended++;
      if (granted != want)
        fail($sformatf("processing round robin gave %0d, expected %0d", granted, want));
      last_proc = granted;
      proc_grants++;
    end
    if (!rst_n) begin
      last_ingest = SRC_INGEST1;
      last_proc   = SRC_DCE;
    end
  end

  // QUIESCE, idle and reset behaviour, seen from the ports
  function automatic int outstanding();
    int total = ar_sent - r_burst;
    for (int s = 0; s < SRC; s++) total += aw_sent[s] - b_seen[s];
    return total;
  endfunction

  always @(posedge clk) begin
    if (quiesce && rst_n) begin
      if ((src_aw_valid & src_aw_ready) != '0) fail("AW taken under QUIESCE");
      if (rd_if.ar_valid && rd_if.ar_ready) fail("AR taken under QUIESCE");
    end
    if (rst_n && idle && outstanding() != 0) begin
      fail($sformatf("idle with %0d bursts outstanding", outstanding()));
    end
    if (!rst_n) begin
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready ||
          rd_if.ar_ready || rd_if.r_valid || evt.axi_err) begin
        fail("handshake output high in reset");
      end
      if ((src_aw_ready | src_w_ready | src_b_valid) != '0) fail("source handshake high in reset");
    end
  end

  // Phases
  function automatic logic all_done();
    if (r_burst != read_addr.size()) return 1'b0;
    for (int s = 0; s < SRC; s++) begin
      if (b_seen[s] != plan_addr[s].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_done(string phase);
    int start = cycle;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        $display("stuck in %s: ar %0d r %0d of %0d", phase, ar_sent, r_burst, read_addr.size());
        for (int s = 0; s < SRC; s++) begin
          $display("  source %0d: aw %0d w %0d b %0d of %0d", s, aw_sent[s], w_burst[s], b_seen[s],
                   plan_addr[s].size());
        end
        $fatal(1, "axi: %s timed out", phase);
      end
    end
  endtask

  task automatic wait_idle(string phase);
    int start = cycle;
    while (!idle) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "axi: no idle in %s", phase);
    end
  endtask

  task automatic check_slave_empty(string phase);
    int b_left = 0;
    for (int id = 0; id < 16; id++) b_left += b_q[id].size();
    if (aw_q.size() != 0 || w_q.size() != 0 || b_left != 0 || ar_q.size() != 0 || m_axi_bvalid ||
        m_axi_rvalid) begin
      fail($sformatf(
           "%s: slave still holds aw %0d w %0d b %0d ar %0d",
           phase,
           aw_q.size(),
           w_q.size(),
           b_left,
           ar_q.size()
           ));
    end
  endtask

  task automatic phase_random(int bursts, int reads);
    for (int s = 0; s < SRC; s++) plan_writes(s, bursts, 5);
    plan_reads(reads, 5);
    wait_done("random traffic");
  endtask

  initial begin
    int partial_source;
    int start;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!idle) fail("not idle after reset");

    // Random traffic
    phase_random(400, 600);
    $display("random traffic done at cycle %0d", cycle);

    // Slow slave, fast sources
    aw_ready_pct = 30;
    w_ready_pct = 40;
    ar_ready_pct = 30;
    b_latency_max = 150;
    r_latency_min = 100;
    r_latency_max = 250;
    r_gap_pct = 40;
    for (int s = 0; s < SRC; s++) begin
      aw_gap_max[s] = 0;
      w_gap_pct[s]  = 0;
    end
    ar_gap_max = 0;
    phase_random(200, 400);
    $display("slow slave done at cycle %0d", cycle);

    // Ingest priority: everybody requesting, fast slave
    aw_ready_pct = 100;
    w_ready_pct = 100;
    ar_ready_pct = 100;
    b_latency_max = 20;
    r_latency_min = 1;
    r_latency_max = 30;
    r_gap_pct = 0;
    aw_gap_max[SRC_INGEST0] = 3;
    aw_gap_max[SRC_INGEST1] = 3;
    for (int s = 0; s < SRC; s++) plan_writes(s, 600, 0);
    plan_reads(200, 0);
    wait_done("ingest priority");
    $display(
        "ingest priority done at cycle %0d: %0d ingest and %0d processing grants, %0d contended",
        cycle, ingest_grants, proc_grants, proc_grants_contended);

    // QUIESCE with reads outstanding and a W burst half sent, then a block
    // reset and more traffic
    aw_ready_pct = 60;
    w_ready_pct = 60;
    ar_ready_pct = 80;
    b_latency_max = 60;
    r_latency_min = 150;
    r_latency_max = 250;
    r_gap_pct = 20;
    for (int s = 0; s < SRC; s++) begin
      aw_gap_max[s] = 6;
      w_gap_pct[s]  = 60;
      plan_writes(s, 60, 40);
    end
    ar_gap_max = 2;
    plan_reads(200, 10);
    start = cycle;
    partial_source = -1;
    while (partial_source < 0) begin
      @(posedge clk);
      for (int s = 0; s < SRC; s++) begin
        if (w_burst[s] < aw_sent[s] && w_beat[s] > 0 && ar_sent - r_burst >= 8) partial_source = s;
      end
      if (cycle - start > TIMEOUT) $fatal(1, "axi: no partial burst to quiesce on");
    end
    quiesce <= 1'b1;
    $display("QUIESCE at cycle %0d: source %0d at beat %0d of burst %0d, %0d reads outstanding",
             cycle, partial_source, w_beat[partial_source], w_burst[partial_source],
             ar_sent - r_burst);
    @(posedge clk);
    wait_idle("QUIESCE");
    if (outstanding() != 0) fail("idle under QUIESCE with bursts outstanding");
    for (int s = 0; s < SRC; s++) begin
      if (w_burst[s] < aw_sent[s]) fail($sformatf("source %0d still owes W beats at idle", s));
    end
    check_slave_empty("QUIESCE");
    $display("idle under QUIESCE at cycle %0d", cycle);
    repeat (20) @(posedge clk);
    if (!idle) fail("idle dropped under QUIESCE");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    quiesce <= 1'b0;
    wait_done("after block reset");
    $display("traffic after block reset done at cycle %0d", cycle);

    // Error storm
    aw_ready_pct = 90;
    w_ready_pct = 90;
    ar_ready_pct = 90;
    b_latency_min = 1;
    b_latency_max = 4;
    r_latency_min = 1;
    r_latency_max = 4;
    r_gap_pct = 0;
    wr_error_pct = 60;
    rd_error_pct = 60;
    for (int s = 0; s < SRC; s++) begin
      aw_gap_max[s] = 0;
      w_gap_pct[s]  = 0;
    end
    ar_gap_max = 0;
    phase_random(100, 300);

    // Single beats that all fail bring two errors a cycle
    wr_error_pct = 100;
    rd_error_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    ar_ready_pct = 100;
    for (int s = 0; s < SRC; s++) begin
      for (int i = 0; i < 100; i++) begin
        plan_len[s].push_back('0);
        plan_addr[s].push_back(random_addr(addr_t'(s + 1) << 32, '0));
      end
    end
    for (int i = 0; i < 500; i++) begin
      read_len.push_back('0);
      read_addr.push_back(random_addr(addr_t'(8) << 32, '0));
    end
    wait_done("error storm");
    wr_error_pct = 3;
    rd_error_pct = 3;
    $display("error storm done at cycle %0d", cycle);

    // AW starved while W flows, so W beats run ahead of their AW
    aw_ready_pct = 5;
    w_ready_pct  = 100;
    phase_random(50, 50);
    $display("W ahead of AW done at cycle %0d", cycle);

    // Sparse traffic, each request taken from an idle port
    aw_ready_pct = 100;
    ar_ready_pct = 100;
    b_latency_min = 1;
    b_latency_max = 10;
    r_latency_min = 1;
    r_latency_max = 10;
    ar_gap_max = 60;
    plan_reads(30, 0);
    wait_done("sparse reads");
    for (int s = 0; s < SRC; s++) begin
      aw_gap_max[s] = 60;
      plan_writes(s, 10, 0);
      wait_done("sparse writes");
    end
    $display("sparse traffic done at cycle %0d", cycle);

    // Drain, and idle without QUIESCE
    wait_idle("drain");
    repeat (10) @(posedge clk);
    check_slave_empty("drain");
    if (expect_wr_event.size() != 0 || expect_rd_event.size() != 0) begin
      fail($sformatf(
           "%0d write and %0d read error events never reported",
           expect_wr_event.size(),
           expect_rd_event.size()
           ));
    end
    if (events_merged == 0) fail("no write and read error ever met in one cycle");
    if (w_ahead_beats < 10) fail($sformatf("only %0d W beats led their AW", w_ahead_beats));
    $display("%0d bursts and %0d beats written, %0d reads, %0d W beats ahead of their AW",
             slave_bursts, slave_beats, r_burst, w_ahead_beats);
    $display("%0d write and %0d read error responses, %0d events, %0d write and read errors met",
             wr_errors_sent, rd_errors_sent, events_seen, events_merged);
    // Every AW, AR, R beat and B response is one check
    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1, "axi: %0d errors", errors);
    $finish;
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME ("axi"),
      .LABEL(""),
      .LIMIT(64'd400_000)
  ) u_watchdog (
      .clk        (clk),
      .passed     ((checks > errors) ? checks - errors : 0),
      .failed     (errors),
      .case_failed(1'b0)
  );

endmodule
