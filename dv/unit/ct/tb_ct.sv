// lip_ct unit testbench
`include "dv/unit/common/tb_watchdog.svh"

module tb_ct #(
    parameter int BUILD = BUILD_RD
);
  import lip_pkg::*;

  localparam int LOG2_N = 9;
  localparam int TIMEOUT = 2_000_000;

  typedef struct {
    cplx_t [1:0] lanes;
    logic last;
    logic eop;
    tag_t tag;
    logic [63:0] raw;
  } elem_t;

  typedef struct {
    longint addr;
    int beats;
    int sent;
    longint ready_at;
    logic ct_block;
  } rd_req_t;

  typedef struct {
    longint addr;
    int beats;
    int got;
  } wr_req_t;

  typedef struct {
    cplx_t [1:0] lanes;
    logic last;
    logic eop;
    tag_t tag;
    longint ready_at;
  } loop_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   busy;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  lip_pass_if pass ();
  lip_rd_if rd ();
  lip_wr_if wr ();
  lip_stream_if #(.LANES(2)) rd_out ();
  lip_stream_if #(.LANES(2)) wr_in ();
  lip_raw_if raw ();
  lip_evt_if evt ();

  lip_ct #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .pass  (pass),
      .busy  (busy),
      .rd    (rd),
      .wr    (wr),
      .rd_out(rd_out),
      .wr_in (wr_in),
      .raw   (raw),
      .evt   (evt)
  );

  assign pass.busy = '0;

  // Traffic knobs, in percent unless noted
  int ar_stall;
  int r_gap;
  int aw_stall;
  int w_stall;
  int b_delay_max;
  int lat_min;
  int lat_max;
  int dp_stall;
  int dp_gap;
  int dp_lat_max;
  longint error_addr;
  logic error_seen;

  // Results of the test in progress
  int passed = 0;
  int failed = 0;
  int errors;
  string test_name;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("  %s: %s (cycle %0d)", test_name, msg, cycle);
  endtask

  // Memory
  beat_t mem[longint];
  beat_t mem_expect[longint];

  function automatic beat_t mem_read(longint addr);
    longint key = addr >> 5;
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic void mem_write(longint addr, beat_t data);
    mem[addr>>5] = data;
  endfunction

  function automatic logic [63:0] word64(longint addr);
    beat_t b = mem_read(addr);
    return b[64*((addr>>3)&3)+:64];
  endfunction

  function automatic void poke64(longint addr, logic [63:0] value);
    beat_t b = mem_read(addr);
    b[64*((addr>>3)&3)+:64] = value;
    mem_write(addr, b);
  endfunction

  function automatic logic [31:0] word32(longint addr);
    beat_t b = mem_read(addr);
    return b[32*((addr>>2)&7)+:32];
  endfunction

  function automatic void poke32(longint addr, logic [31:0] value);
    beat_t b = mem_read(addr);
    b[32*((addr>>2)&7)+:32] = value;
    mem_write(addr, b);
  endfunction

  // Read side expectations
  longint rd_order[$];
  int rd_index;
  int status_expect[longint];
  int status_seen[longint];
  bit block_read[longint];
  int reads_outstanding;
  int reads_outstanding_max;
  int rd_beats;
  logic stop_seen;
  longint stop_cycle;
  int late_issues;
  int stop_reads;
  int stop_writes;

  // Write side expectations
  int block_writes[longint];
  longint write_lo;
  longint write_hi;
  bit in_place;
  int aw_count;
  int w_count;

  // Stream expectations
  elem_t stream_expect[$];
  logic [63:0] raw_expect[$];
  int stream_count;
  int slot_bad_count;
  int slot_bad_expect;
  int input_stalls;
  pass_t pass_now;
  int single_lane;

  // Read port model
  rd_req_t rd_queue[$];
  logic ar_was_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd.ar_ready <= 1'b0;
      rd.r_valid <= 1'b0;
      rd.r_last <= 1'b0;
      rd.r_resp <= RESP_OKAY;
      ar_was_valid <= 1'b0;
      rd_queue.delete();
      reads_outstanding = 0;
    end else begin
      ar_was_valid <= rd.ar_valid && !rd.ar_ready;
      if (rd.ar_valid && rd.ar_ready) begin
        rd_req_t req;
        longint  a;
        a = longint'(rd.ar_addr);
        req.addr = a;
        req.beats = int'(rd.ar_len) + 1;
        req.sent = 0;
        req.ready_at = cycle + lat_min + $urandom_range(lat_max - lat_min);
        req.ct_block = (pass_now inside {PASS_B, PASS_C, PASS_D, PASS_S3});
        if (stop_seen && !ar_was_valid && cycle > stop_cycle + 1) late_issues++;
        if ((a & 'hFFF) + req.beats * 32 > 4096) fail("read crosses 4 KB");
        if (a % 32 != 0) fail("read not beat aligned");
        if (req.ct_block && (req.beats != 2 || a % 64 != 0)) fail("CT read is not one block");
        if (pass_now == PASS_S1 && req.beats != 1 && !status_expect.exists(a)) begin
          fail("S1 ring read is not one beat");
        end
        if (pass_now inside {PASS_T, PASS_S2} && req.beats > 2) fail("read longer than 2 beats");
        for (int i = 0; i < req.beats; i++) begin
          longint beat;
          beat = a + 32 * i;
          if (status_expect.exists(beat)) begin
            status_seen[beat] = status_seen.exists(beat) ? status_seen[beat] + 1 : 1;
            if (status_seen[beat] > status_expect[beat]) fail("status beat read too often");
          end else if (rd_index >= rd_order.size()) begin
            fail($sformatf("read beyond the pass at %h", beat));
          end else if (rd_order[rd_index] != beat) begin
            fail($sformatf("read %h, expected %h", beat, rd_order[rd_index]));
            rd_index++;
          end else begin
            rd_index++;
          end
        end
        rd_queue.push_back(req);
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
      end
      rd.ar_ready <= $urandom_range(99) >= ar_stall;

      rd.r_valid  <= 1'b0;
      rd.r_last   <= 1'b0;
      if (rd_queue.size() != 0 && rd_queue[0].ready_at <= cycle && $urandom_range(
              99
          ) >= r_gap) begin
        rd.r_valid <= 1'b1;
        rd.r_data  <= mem_read(rd_queue[0].addr + 32 * rd_queue[0].sent);
        rd.r_resp  <= (rd_queue[0].addr == error_addr) ? RESP_SLVERR : RESP_OKAY;
        if (rd_queue[0].addr == error_addr) error_seen <= 1'b1;
        rd_queue[0].sent++;
        rd_beats++;
        if (rd_queue[0].sent == rd_queue[0].beats) begin
          rd.r_last <= 1'b1;
          if (rd_queue[0].ct_block) block_read[rd_queue[0].addr>>6] = 1;
          void'(rd_queue.pop_front());
          reads_outstanding--;
        end
      end
    end
  end

  // Write port model
  wr_req_t wr_queue[$];
  longint b_queue[$];
  logic aw_was_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_ready <= 1'b0;
      wr.w_ready <= 1'b0;
      wr.b_valid <= 1'b0;
      wr.b_resp <= RESP_OKAY;
      aw_was_valid <= 1'b0;
      wr_queue.delete();
      b_queue.delete();
    end else begin
      aw_was_valid <= wr.aw_valid && !wr.aw_ready;
      if (wr.aw_valid && wr.aw_ready) begin
        wr_req_t req;
        longint  a;
        a = longint'(wr.aw_addr);
        req.addr = a;
        req.beats = int'(wr.aw_len) + 1;
        req.got = 0;
        if (stop_seen && !aw_was_valid && cycle > stop_cycle + 1) late_issues++;
        if (pass_now == PASS_S1) begin
          if (req.beats != 1 || a % 32 != 0) fail("auxiliary write is not one beat");
        end else if (req.beats != 2 || a % 64 != 0) begin
          fail("write is not one block");
        end
        if (a < write_lo || a >= write_hi) fail($sformatf("write outside the target area at %h", a));
        if (in_place && !block_read[a>>6]) fail($sformatf("block %h written before its read", a));
        if (block_writes.exists(a >> 5)) begin
          fail($sformatf("block %h written twice", a));
          block_writes[a>>5]++;
        end else begin
          block_writes[a>>5] = 1;
        end
        wr_queue.push_back(req);
        aw_count++;
      end
      wr.aw_ready <= $urandom_range(99) >= aw_stall;

      if (wr.w_valid && wr.w_ready) begin
        if (wr_queue.size() == 0) begin
          fail("W beat without AW");
        end else begin
          if (wr.w_strb != '1) fail("partial strobe");
          if (wr.w_last != (wr_queue[0].got == wr_queue[0].beats - 1)) fail("w_last misplaced");
          mem_write(wr_queue[0].addr + 32 * wr_queue[0].got, wr.w_data);
          wr_queue[0].got++;
          if (wr_queue[0].got == wr_queue[0].beats) begin
            void'(wr_queue.pop_front());
            b_queue.push_back(cycle + 1 + $urandom_range(b_delay_max));
          end
        end
        w_count++;
      end
      wr.w_ready <= $urandom_range(99) >= w_stall;

      wr.b_valid <= 1'b0;
      if (b_queue.size() != 0 && b_queue[0] <= cycle) begin
        wr.b_valid <= 1'b1;
        void'(b_queue.pop_front());
      end
    end
  end

  function automatic int writes_pending();
    return b_queue.size() + wr_queue.size();
  endfunction

  // Datapath stand-in, rd_out to wr_in with latency, gaps and a fixed transform
  loop_t loop_queue[$];

  function automatic cplx_t transform(cplx_t x);
    cplx_t y;
    y.re = x.im;
    y.im = {~x.re[31], x.re[30:0]};
    return y;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || pass.ctl.stop) begin
      rd_out.ready <= 1'b0;
      wr_in.valid  <= 1'b0;
      loop_queue.delete();
    end else begin
      if (rd_out.valid && rd_out.ready && pass_now inside {PASS_A, PASS_B, PASS_C, PASS_S1, PASS_S2})
      begin
        loop_t item;
        item.lanes[0] = transform(rd_out.data[0]);
        item.lanes[1] = single_lane ? '0 : transform(rd_out.data[1]);
        item.last = rd_out.last;
        item.eop = rd_out.eop;
        item.tag = rd_out.tag;
        item.ready_at = cycle + $urandom_range(dp_lat_max);
        loop_queue.push_back(item);
      end
      rd_out.ready <= ($urandom_range(99) >= dp_stall) && (loop_queue.size() < 48);

      if (wr_in.valid && wr_in.ready) void'(loop_queue.pop_front());
      if (!(wr_in.valid && !wr_in.ready)) begin
        wr_in.valid <= 1'b0;
        if (loop_queue.size() != 0 && loop_queue[0].ready_at <= cycle && $urandom_range(
                99
            ) >= dp_gap) begin
          wr_in.valid <= 1'b1;
          wr_in.data  <= loop_queue[0].lanes;
          wr_in.last  <= loop_queue[0].last;
          wr_in.eop   <= loop_queue[0].eop;
          wr_in.tag   <= loop_queue[0].tag;
        end
      end
    end
  end

  // Stream and tap checks
  always @(posedge clk) begin
    if (rst_n && rd_out.valid && rd_out.ready) begin
      stream_count++;
      if (stop_seen && cycle > stop_cycle + 1) fail("stream beat after stop");
      if (stream_expect.size() == 0) begin
        fail("unexpected stream beat");
      end else begin
        elem_t e;
        e = stream_expect.pop_front();
        if (rd_out.data[0] != e.lanes[0] || (!single_lane && rd_out.data[1] != e.lanes[1])) begin
          fail($sformatf("stream data %h, expected %h", rd_out.data, e.lanes));
        end
        if (rd_out.last != e.last || rd_out.eop != e.eop) fail("stream last or eop wrong");
        if (rd_out.tag != e.tag) fail($sformatf("tag %h, expected %h", rd_out.tag, e.tag));
        if (pass_now inside {PASS_A, PASS_S1}) raw_expect.push_back(e.raw);
      end
    end
    if (rst_n && raw.valid) begin
      if (raw_expect.size() == 0) fail("raw tap without a sample");
      else if ({raw.data_odd, raw.data} != raw_expect.pop_front()) fail("raw tap data wrong");
    end
    if (rst_n && evt.slot_bad) slot_bad_count++;
    if (rst_n && wr_in.valid && !wr_in.ready) input_stalls++;
  end

  // Reference conversion of one int16 through binary64
  function automatic fp32_t int_to_fp(logic [15:0] value);
    logic [63:0] d;
    if (value == 0) return FP_ZERO;
    d = $realtobits(real'($signed(value)));
    return {d[63], 8'(int'(d[62:52]) - 1023 + 127), d[51:29]};
  endfunction

  function automatic cplx_t raw_to_cplx(logic [31:0] raw_word);
    cplx_t c;
    c.re = int_to_fp(raw_word[15:0]);
    c.im = int_to_fp(raw_word[31:16]);
    return c;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Job parameters of the pass under test
  job_prm_t prm;
  ingest_cfg_t ring;

  function automatic int n_r();
    return 1 << prm.log2_nr;
  endfunction

  function automatic int n_p();
    return 1 << prm.log2_np;
  endfunction

  function automatic int cell_pairs();
    return (n_r() - int'(prm.chirp_len)) / 2;
  endfunction

  function automatic longint block_addr(int cp, int pq);
    return longint'(prm.work_base) + (longint'(cp) * (n_p() / 4) + pq) * 64;
  endfunction

  function automatic longint sample_addr(int range_cell, int pulse);
    return block_addr(range_cell / 2, pulse / 4) + (2 * (pulse % 4) + (range_cell % 2)) * 8;
  endfunction

  function automatic longint slot_addr(int pulse);
    longint slot = (longint'(prm.p0) + pulse) & ((64'd1 << ring.log2_slots) - 1);
    return longint'(ring.ring_base) + slot * n_r() * 4;
  endfunction

  function automatic longint status_addr(int pulse);
    longint slot = (longint'(prm.p0) + pulse) & ((64'd1 << ring.log2_slots) - 1);
    return longint'(ring.status_base) + slot * 8;
  endfunction

  // Status beats of the segment, the first and last one shared when the ring
  // holds fewer than N_p + 4 slots. Neighbouring words outside the segment
  // must not count.
  task automatic expect_status_beats();
    int offset = int'(prm.p0 % 4);
    int beats = n_p() / 4 + (offset != 0 ? 1 : 0);
    for (int i = 0; i < beats; i++) begin
      longint beat = status_addr(4 * i - offset) & ~64'd31;
      status_expect[beat] = status_expect.exists(beat) ? status_expect[beat] + 1 : 1;
    end
    for (int k = 1; k <= 4; k++) begin
      if (n_p() + k <= (1 << ring.log2_slots)) begin
        poke32(status_addr(-k), 32'hDEAD_0000);
        poke32(status_addr(n_p() - 1 + k), 32'hDEAD_0000);
      end
    end
  endtask

  task automatic clear_expect();
    rd_order.delete();
    rd_index = 0;
    status_expect.delete();
    status_seen.delete();
    block_read.delete();
    block_writes.delete();
    stream_expect.delete();
    raw_expect.delete();
    mem_expect.delete();
    reads_outstanding_max = 0;
    rd_beats = 0;
    stream_count = 0;
    slot_bad_count = 0;
    input_stalls = 0;
    aw_count = 0;
    w_count = 0;
    late_issues = 0;
    in_place = 0;
    error_addr = -1;
    error_seen = 1'b0;
    write_lo = 0;
    write_hi = 0;
    single_lane = 1;
  endtask

  function automatic void expect_elem(cplx_t lane0, cplx_t lane1, logic last, logic eop, tag_t tag,
                                      logic [63:0] raw_word);
    elem_t e;
    e.lanes[0] = lane0;
    e.lanes[1] = lane1;
    e.last = last;
    e.eop = eop;
    e.tag = tag;
    e.raw = raw_word;
    stream_expect.push_back(e);
  endfunction

  // Pass R and W tables
  task automatic setup_table(pass_t p);
    longint base = (p == PASS_W) ? longint'(prm.atable_base) : longint'(prm.rtable_base);
    int count = (p == PASS_W) ? n_p() : int'(prm.chirp_len);
    bit complex_table = (p == PASS_R) && prm.replica;
    int bytes = count * (complex_table ? 8 : 4);
    for (int b = 0; b < (bytes + 31) / 32; b++) begin
      mem_write(base + 32 * b, {8{$urandom()}} ^ {rand64(), rand64(), rand64(), rand64()});
      rd_order.push_back(base + 32 * b);
    end
    for (int i = 0; i < count; i++) begin
      cplx_t v;
      if (complex_table) v = word64(base + 8 * i);
      else v = '{im: FP_ZERO, re: word32(base + 4 * i)};
      expect_elem(v, '0, i == count - 1, i == count - 1, '0, '0);
    end
  endtask

  // Pass A ring, status words and the expected work image
  task automatic setup_ring(int bad_slots);
    int bad_expect = 0;
    for (int j = 0; j < n_p(); j++) begin
      longint slot_base = slot_addr(j);
      logic [31:0] count_word = prm.p0 + j;
      logic [31:0] flag_word = '0;
      for (int r = 0; r < n_r(); r += 8) begin
        mem_write(slot_base + 4 * r, {rand64(), rand64(), rand64(), rand64()});
        rd_order.push_back(slot_base + 4 * r);
      end
      if (bad_slots != 0 && $urandom_range(n_p() - 1) < bad_slots) begin
        if ($urandom_range(1)) count_word ^= 32'h0001_0000;
        else flag_word[$urandom_range(3)] = 1'b1;
        bad_expect++;
      end
      poke32(status_addr(j), count_word);
      poke32(status_addr(j) + 4, flag_word);
      for (int r = 0; r < n_r(); r++) begin
        logic [31:0] raw_word = word32(slot_base + 4 * r);
        expect_elem(raw_to_cplx(raw_word), '0, r == n_r() - 1, j == n_p() - 1 && r == n_r() - 1,
                    tag_t'(j), raw_word);
        if (r < 2 * cell_pairs()) begin
          mem_expect[sample_addr(r, j)] = transform(raw_to_cplx(raw_word));
        end
      end
    end
    expect_status_beats();
    slot_bad_expect = bad_expect;
  endtask

  // Passes B, C and D read the work buffer
  task automatic setup_work(pass_t p);
    int quads = n_p() / 4;
    for (int cp = 0; cp < cell_pairs(); cp++) begin
      for (int pq = 0; pq < quads; pq++) begin
        mem_write(block_addr(cp, pq), {rand64(), rand64(), rand64(), rand64()});
        mem_write(block_addr(cp, pq) + 32, {rand64(), rand64(), rand64(), rand64()});
      end
    end
    if (p == PASS_C) begin
      for (int g = 0; g < quads; g++) begin
        for (int cp = 0; cp < cell_pairs(); cp++) begin
          rd_order.push_back(block_addr(cp, g));
          rd_order.push_back(block_addr(cp, g) + 32);
          for (int b = 0; b < 4; b++) begin
            expect_elem(word64(sample_addr(2 * cp, 4 * g + b)), word64(
                        sample_addr(2 * cp + 1, 4 * g + b)), cp == cell_pairs() - 1 && b == 3,
                        g == quads - 1 && cp == cell_pairs() - 1 && b == 3, tag_t'({g[5:0], b[1:0]
                        }), '0);
          end
        end
      end
    end else begin
      for (int cp = 0; cp < cell_pairs(); cp++) begin
        for (int pq = 0; pq < quads; pq++) begin
          rd_order.push_back(block_addr(cp, pq));
          rd_order.push_back(block_addr(cp, pq) + 32);
        end
        for (int j = 0; j < n_p(); j++) begin
          expect_elem(word64(sample_addr(2 * cp, j)), word64(sample_addr(2 * cp + 1, j)),
                      j == n_p() - 1, cp == cell_pairs() - 1 && j == n_p() - 1, tag_t'(cp), '0);
        end
      end
    end
    if (p != PASS_D) begin
      for (int cp = 0; cp < 2 * cell_pairs(); cp++) begin
        for (int j = 0; j < n_p(); j++) begin
          mem_expect[sample_addr(cp, j)] = transform(word64(sample_addr(cp, j)));
        end
      end
    end
    single_lane = 0;
  endtask

  // Pass T, range window then azimuth window
  task automatic setup_windows();
    longint bases[2] = '{longint'(prm.rtable_base), longint'(prm.atable_base)};
    int counts[2] = '{n_r(), n_p()};
    for (int t = 0; t < 2; t++) begin
      for (int b = 0; b < counts[t] / 8; b++) begin
        mem_write(bases[t] + 32 * b, {rand64(), rand64(), rand64(), rand64()});
        rd_order.push_back(bases[t] + 32 * b);
      end
      for (int i = 0; i < counts[t]; i++) begin
        expect_elem('{im: FP_ZERO, re: word32(bases[t] + 4 * i)}, '0, i == counts[t] - 1,
                    t == 1 && i == counts[t] - 1, tag_t'(t), '0);
      end
    end
  endtask

  // CS ring: 32-byte blocks of 2 cells by 4 slots, a column per cell pair
  function automatic longint cs_sample_addr(int range_cell, int pulse);
    longint slots = 64'd1 << ring.log2_slots;
    longint slot = (longint'(prm.p0) + pulse) & (slots - 1);
    return longint'(ring.ring_base) + ((range_cell / 2) * (slots / 4) + slot / 4) * 32 +
        (2 * (slot % 4) + range_cell % 2) * 4;
  endfunction

  function automatic longint aux_addr(int range_cell, int bin);
    return longint'(prm.aux_base) + (longint'(bin) * n_r() + range_cell) * 8;
  endfunction

  // Pass S1 ring, status words and the expected auxiliary image
  task automatic setup_cs_ring(int bad_slots);
    int bad_expect = 0;
    int offset = int'(prm.p0 % 4);
    int line_beats = n_p() / 4 + (offset != 0 ? 1 : 0);
    for (int j = 0; j < n_p(); j++) begin
      logic [31:0] count_word = prm.p0 + j;
      logic [31:0] flag_word = '0;
      if (bad_slots != 0 && $urandom_range(n_p() - 1) < bad_slots) begin
        if ($urandom_range(1)) count_word ^= 32'h0100_0000;
        else flag_word[$urandom_range(3)] = 1'b1;
        bad_expect++;
      end
      poke32(status_addr(j), count_word);
      poke32(status_addr(j) + 4, flag_word);
    end
    expect_status_beats();
    slot_bad_expect = bad_expect;

    for (int cp = 0; cp < n_r() / 2; cp++) begin
      for (int b = 0; b < line_beats; b++) begin
        longint beat = cs_sample_addr(2 * cp, 4 * b - offset) & ~64'd31;
        if (!mem.exists(beat >> 5)) mem_write(beat, {rand64(), rand64(), rand64(), rand64()});
        rd_order.push_back(beat);
      end
      for (int j = 0; j < n_p(); j++) begin
        logic [31:0] even = word32(cs_sample_addr(2 * cp, j));
        logic [31:0] odd = word32(cs_sample_addr(2 * cp + 1, j));
        expect_elem(raw_to_cplx(even), raw_to_cplx(odd), j == n_p() - 1,
                    cp == n_r() / 2 - 1 && j == n_p() - 1, tag_t'(cp), {odd, even});
        mem_expect[aux_addr(2 * cp, j)] = transform(raw_to_cplx(even));
        mem_expect[aux_addr(2 * cp + 1, j)] = transform(raw_to_cplx(odd));
      end
    end
    single_lane = 0;
  endtask

  // Pass S2 reads the auxiliary buffer and writes the valid cells as pass A
  task automatic setup_aux();
    for (int b = 0; b < n_r() * n_p() / 4; b++) begin
      mem_write(longint'(prm.aux_base) + 32 * b, {rand64(), rand64(), rand64(), rand64()});
      rd_order.push_back(longint'(prm.aux_base) + 32 * b);
    end
    for (int k = 0; k < n_p(); k++) begin
      for (int r = 0; r < n_r(); r++) begin
        cplx_t v = word64(aux_addr(r, k));
        expect_elem(v, '0, r == n_r() - 1, k == n_p() - 1 && r == n_r() - 1, tag_t'(k), '0);
        if (r < 2 * cell_pairs()) mem_expect[sample_addr(r, k)] = transform(v);
      end
    end
  endtask

  task automatic setup_pass(pass_t p, int bad_slots);
    case (p)
      PASS_R, PASS_W: setup_table(p);
      PASS_A: setup_ring(bad_slots);
      PASS_T: setup_windows();
      PASS_S1: setup_cs_ring(bad_slots);
      PASS_S2: setup_aux();
      default: setup_work(p);
    endcase
  endtask

  // Run one pass, optionally stopping it once enough reads are in flight
  task automatic run_pass(pass_t p, int stop_at_reads, output longint cycles,
                          input int stop_after = 0);
    longint start_cycle;
    pass_now  = p;
    stop_seen = 1'b0;
    if (p inside {PASS_A, PASS_B, PASS_C, PASS_S2}) begin
      write_lo = longint'(prm.work_base);
      write_hi = longint'(prm.work_base) + longint'(cell_pairs()) * n_p() * 16;
    end
    if (p == PASS_S1) begin
      write_lo = longint'(prm.aux_base);
      write_hi = longint'(prm.aux_base) + longint'(n_r()) * n_p() * 8;
    end
    in_place = p inside {PASS_B, PASS_C};
    @(posedge clk);
    pass.ctl.pass  <= p;
    pass.ctl.prm   <= prm;
    pass.ctl.ring  <= ring;
    pass.ctl.start <= 1'b1;
    @(posedge clk);
    pass.ctl.start <= 1'b0;
    start_cycle = cycle;
    @(posedge clk);
    if (!busy) fail("busy not raised after start");
    while (busy && cycle - start_cycle < TIMEOUT) begin
      if (stop_at_reads > 0 && !stop_seen && (error_addr >= 0 ? error_seen :
          reads_outstanding >= stop_at_reads && cycle - start_cycle >= stop_after)) begin
        pass.ctl.stop <= 1'b1;
        stop_seen   = 1'b1;
        stop_cycle  = cycle;
        stop_reads  = reads_outstanding;
        stop_writes = writes_pending();
        @(posedge clk);
        pass.ctl.stop <= 1'b0;
      end else begin
        @(posedge clk);
      end
    end
    cycles = cycle - start_cycle;
    // A hung pass would make every later case wait out its own timeout
    if (busy) begin
      fail("pass did not finish");
      $display("tb_ct: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ct: %s hung, later cases not run", test_name);
    end
    if (stop_at_reads > 0 && !stop_seen) fail("stop point never reached");
    if (reads_outstanding != 0) fail("reads outstanding after busy fell");
    if (writes_pending() != 0) fail("writes outstanding after busy fell");
    if (w_count != (p == PASS_S1 ? 1 : 2) * aw_count) fail("W beats owed after busy fell");
    repeat (4) @(posedge clk);
    pass_now = PASS_NONE;
  endtask

  // Final checks of a pass that ran to its end
  task automatic check_complete(pass_t p);
    if (rd_index != rd_order.size())
      fail($sformatf("%0d of %0d beats read", rd_index, rd_order.size()));
    foreach (status_expect[beat]) begin
      if (!status_seen.exists(beat) || status_seen[beat] != status_expect[beat]) begin
        fail($sformatf("status beat %h not read as often as expected", beat));
      end
    end
    if (stream_expect.size() != 0)
      fail($sformatf("%0d stream beats missing", stream_expect.size()));
    if (raw_expect.size() != 0) fail("raw tap beats missing");
    if (p inside {PASS_A, PASS_S1} && slot_bad_count != slot_bad_expect) begin
      fail($sformatf("slot_bad %0d, expected %0d", slot_bad_count, slot_bad_expect));
    end
    if (p inside {PASS_A, PASS_S1} && slot_bad_expect != 0) begin
      $display("  %0d bad slots counted", slot_bad_count);
    end
    if (p inside {PASS_A, PASS_B, PASS_C, PASS_S1, PASS_S2}) begin
      int blocks = (p == PASS_S1) ? n_r() * n_p() / 4 : cell_pairs() * n_p() / 4;
      if (block_writes.num() != blocks)
        fail($sformatf("%0d of %0d blocks written", block_writes.num(), blocks));
      foreach (mem_expect[a]) begin
        if (word64(a) != mem_expect[a]) begin
          fail($sformatf("work sample at %h is %h, expected %h", a, word64(a), mem_expect[a]));
        end
      end
    end else if (aw_count != 0) begin
      fail("pass wrote memory");
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    clear_expect();
  endtask

  task automatic end_test();
    if (errors == 0) passed++;
    else failed++;
    $display("%-28s %s", test_name, errors == 0 ? "pass" : $sformatf("FAIL (%0d errors)", errors));
  endtask

  task automatic traffic(bit busy_memory, bit fixed_latency = 0);
    lat_min = fixed_latency ? 250 : 100;
    lat_max = 250;
    if (busy_memory) begin
      ar_stall = 30;
      r_gap = 20;
      aw_stall = 30;
      w_stall = 30;
      b_delay_max = 40;
      dp_stall = 25;
      dp_gap = 25;
      dp_lat_max = 30;
    end else begin
      ar_stall = 0;
      r_gap = 0;
      aw_stall = 0;
      w_stall = 0;
      b_delay_max = 0;
      dp_stall = 0;
      dp_gap = 0;
      dp_lat_max = 0;
    end
  endtask

  task automatic base_params(int log2_nr, int log2_np, int chirp);
    prm = '0;
    prm.log2_nr = log2n_t'(log2_nr);
    prm.log2_np = log2n_t'(log2_np);
    prm.chirp_len = 15'(chirp);
    prm.p0 = 32'h1234_5677;
    prm.work_base = 40'h10_0000_0000;
    prm.rtable_base = 40'h00_4000_0fc0;
    prm.atable_base = 40'h00_5000_0080;
    prm.aux_base = 40'h08_0000_0000;
    ring = '0;
    ring.log2_nr = log2n_t'(log2_nr);
    ring.log2_slots = 5'(log2_np + 1);
    ring.ring_base = 40'h00_2000_0040;
    ring.status_base = 40'h00_3000_0000;
  endtask

  // One complete pass with checks, returning its samples per cycle
  task automatic pass_test(string name, pass_t p, bit busy_memory, bit fixed_latency,
                           output real rate);
    longint cycles;
    real samples;
    begin_test(name);
    traffic(busy_memory, fixed_latency);
    mem.delete();
    setup_pass(p, busy_memory ? 6 : 0);
    run_pass(p, 0, cycles);
    check_complete(p);
    samples = real'(stream_count) * (single_lane ? 1.0 : 2.0);
    rate = samples / real'(cycles);
    $display("  %0d samples in %0d cycles, %0.3f samples per cycle, %0d reads in flight at most",
             int'(samples), cycles, rate, reads_outstanding_max);
    end_test();
  endtask

  // The ring pass before must have met at least one bad slot
  task automatic expect_bad_slots(string name);
    if (slot_bad_expect == 0) begin
      test_name = name;
      errors = 0;
      fail("no bad slot was drawn");
      end_test();
    end
  endtask

  // WCB against a slow W channel, which must stall the pass input
  task automatic slow_w_test(string name, pass_t p);
    longint cycles;
    begin_test(name);
    traffic(1);
    w_stall  = 85;
    aw_stall = 60;
    mem.delete();
    setup_pass(p, 0);
    run_pass(p, 0, cycles);
    check_complete(p);
    if (input_stalls == 0) fail("the WCB never stalled its input");
    $display("  input stalled in %0d cycles", input_stalls);
    end_test();
  endtask

  // Rate check against the pass target at 250 cycles of read latency
  task automatic rate_test(string name, pass_t p, real target);
    real rate;
    pass_test(name, p, 0, 1, rate);
    test_name = {name, " rate"};
    errors = 0;
    if (rate < 0.95 * target)
      fail($sformatf("%0.3f samples per cycle, target %0.1f", rate, target));
    if (!(p inside {PASS_A, PASS_T}) && reads_outstanding_max < 128) begin
      fail($sformatf("only %0d reads in flight", reads_outstanding_max));
    end
    end_test();
  endtask

  // A clean pass after a stop or a reset
  task automatic next_pass_test(string name, pass_t p);
    longint cycles;
    begin_test(name);
    traffic(1);
    mem.delete();
    setup_pass(p, 0);
    run_pass(p, 0, cycles);
    check_complete(p);
    end_test();
  endtask

  // Stop with reads in flight, or at an error response on the read with
  // index error_read, then a clean pass must follow
  task automatic stop_test(string name, pass_t p, int stop_at_reads, int stop_after,
                           int error_read = -1);
    longint cycles;
    begin_test(name);
    traffic(1, stop_after == 0);
    if (stop_after == 0) ar_stall = 0;
    mem.delete();
    setup_pass(p, 0);
    if (error_read >= 0) error_addr = rd_order[error_read];
    run_pass(p, stop_at_reads, cycles, stop_after);
    if (late_issues != 0) fail($sformatf("%0d requests issued after stop", late_issues));
    $display("  stopped with %0d reads and %0d writes in flight, idle %0d cycles after start",
             stop_reads, stop_writes, cycles);
    end_test();
    next_pass_test({name, ", next pass"}, (BUILD == BUILD_CS) ? PASS_S2 : PASS_B);
  endtask

  // Reset of the unit and the memory model together in mid-pass
  task automatic reset_test(string name, pass_t p, int after);
    begin_test(name);
    traffic(1);
    mem.delete();
    setup_pass(p, 0);
    pass_now = p;
    write_lo = 0;
    write_hi = 64'h7FFF_FFFF_FFFF;
    @(posedge clk);
    pass.ctl.pass  <= p;
    pass.ctl.prm   <= prm;
    pass.ctl.ring  <= ring;
    pass.ctl.start <= 1'b1;
    @(posedge clk);
    pass.ctl.start <= 1'b0;
    repeat (after) @(posedge clk);
    if (!busy) fail("pass ended before the reset");
    if (reads_outstanding == 0 && writes_pending() == 0) fail("nothing in flight at the reset");
    $display("  reset with %0d reads and %0d writes in flight", reads_outstanding,
             writes_pending());
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (rd.ar_valid || wr.aw_valid || wr.w_valid || rd_out.valid || busy) begin
      fail("request or busy in reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (busy || rd.ar_valid || wr.aw_valid || wr.w_valid || rd_out.valid) begin
      fail("activity in the first cycle after reset");
    end
    repeat (4) @(posedge clk);
    pass_now = PASS_NONE;
    end_test();
    next_pass_test({name, ", next pass"}, p);
  endtask

  // Random CS geometry on the fixed seed
  task automatic random_cs_params();
    int log2_nr = 8 + $urandom_range(1);
    int log2_np = 8 + $urandom_range(1);
    base_params(log2_nr, log2_np, 4 * (1 + $urandom_range((1 << log2_nr) / 8 - 1)));
    prm.p0 = $urandom();
    ring.log2_slots = 5'(log2_np + $urandom_range(2));
  endtask

  real rate;

  initial begin
    pass.ctl   = '0;
    wr_in.data = '0;
    wr_in.last = 1'b0;
    wr_in.eop  = 1'b0;
    wr_in.tag  = '0;
    traffic(0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (BUILD == BUILD_CS) begin
      run_cs_tests();
    end else begin
      run_rd_tests();
    end

    $display("tb_ct: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ct failed");
    $finish;
  end

  task automatic run_rd_tests();
    // Tables
    base_params(9, 8, 44);
    pass_test("R window", PASS_R, 1, 0, rate);
    prm.replica   = 1'b1;
    prm.chirp_len = 15'd64;
    pass_test("R replica", PASS_R, 1, 0, rate);
    base_params(9, 9, 44);
    pass_test("W window", PASS_W, 1, 0, rate);

    // Passes under random latency and backpressure
    base_params(8, 6, 32);
    pass_test("A ring wrap, bad slots", PASS_A, 1, 0, rate);
    expect_bad_slots("A bad slots drawn");
    prm.p0 = 32'hFFFF_FFF0;
    pass_test("A count wrap", PASS_A, 1, 0, rate);
    base_params(9, 5, 100);
    pass_test("B random", PASS_B, 1, 0, rate);
    pass_test("C random", PASS_C, 1, 0, rate);
    pass_test("D random", PASS_D, 1, 0, rate);

    // WCB with a slow W channel
    base_params(8, 5, 16);
    slow_w_test("A slow W channel", PASS_A);

    // Throughput at 250 cycles of latency
    base_params(8, 8, 32);
    rate_test("A throughput", PASS_A, 1.0);
    rate_test("B throughput", PASS_B, 2.0);
    rate_test("C throughput", PASS_C, 2.0);
    rate_test("D throughput", PASS_D, 2.0);

    // Stops in mid-pass
    base_params(8, 6, 32);
    stop_test("B stop, 128 reads", PASS_B, 128, 0);
    stop_test("B stop, mid-pass", PASS_B, 20, 3000);
    stop_test("C stop, mid-pass", PASS_C, 20, 3000);
    stop_test("A stop, mid-pass", PASS_A, 1, 6000);

    // The RD build has no CS pass
    begin_test("S1 absent in the RD build");
    base_params(8, 6, 32);
    @(posedge clk);
    pass.ctl.pass  <= PASS_S1;
    pass.ctl.prm   <= prm;
    pass.ctl.ring  <= ring;
    pass.ctl.start <= 1'b1;
    @(posedge clk);
    pass.ctl.start <= 1'b0;
    repeat (20) begin
      @(posedge clk);
      if (rd.ar_valid || wr.aw_valid || rd_out.valid) fail("S1 issued a request");
    end
    if (busy) fail("S1 still busy");
    end_test();
  endtask

  task automatic run_cs_tests();
    real rate;

    // Window tables
    base_params(9, 8, 44);
    pass_test("T windows", PASS_T, 1, 0, rate);

    // Raw pass from the CS ring, P0 mid-block
    base_params(8, 6, 32);
    pass_test("S1 ring wrap, bad slots", PASS_S1, 1, 0, rate);
    expect_bad_slots("S1 bad slots drawn");
    base_params(8, 8, 32);
    prm.p0 = 32'd5942;
    ring.log2_slots = 5'd13;
    pass_test("S1 P0 5,942", PASS_S1, 1, 0, rate);
    prm.p0 = 32'hFFFF_FFF1;
    ring.log2_slots = 5'd8;
    pass_test("S1 count wrap, full ring", PASS_S1, 1, 0, rate);
    base_params(9, 8, 100);
    pass_test("S2 random", PASS_S2, 1, 0, rate);
    pass_test("S3 random", PASS_S3, 1, 0, rate);
    for (int i = 0; i < 3; i++) begin
      random_cs_params();
      pass_test($sformatf("S1 random geometry %0d", i), PASS_S1, 1, 0, rate);
      pass_test($sformatf("S2 random geometry %0d", i), PASS_S2, 1, 0, rate);
    end

    // Transposing WCB with a slow W channel
    base_params(8, 8, 16);
    prm.p0 = 32'd2;
    slow_w_test("S1 slow W channel", PASS_S1);

    // Throughput at 250 cycles of latency
    base_params(8, 8, 32);
    rate_test("S1 throughput", PASS_S1, 2.0);
    rate_test("S2 throughput", PASS_S2, 1.0);
    rate_test("S3 throughput", PASS_S3, 2.0);

    // Stops, read errors and resets in mid-pass
    base_params(8, 6, 32);
    stop_test("S1 stop, 128 reads", PASS_S1, 128, 0);
    stop_test("S1 stop, mid-pass", PASS_S1, 20, 3000);
    stop_test("S2 stop, mid-pass", PASS_S2, 20, 3000);
    stop_test("S3 stop, 128 reads", PASS_S3, 128, 0);
    stop_test("S1 read error", PASS_S1, 1, 0, 300);
    stop_test("S2 read error", PASS_S2, 1, 0, 400);
    reset_test("S1 reset in mid-pass", PASS_S1, 2500);
    reset_test("S2 reset in mid-pass", PASS_S2, 2500);
  endtask

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME ("tb_ct"),
      .LIMIT((BUILD == BUILD_CS) ? 64'd9_000_000 : 64'd1_200_000)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(errors != 0)
  );

endmodule
