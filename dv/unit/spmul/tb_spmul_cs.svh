// CS build: pass T and the three S2 lanes

  // Window tables as pass T left them
  fp32_t range_window[N];
  fp32_t azimuth_window[N];
  int cs_checked = 0;
  int idle_violations = 0;

  typedef struct {
    cplx_t data;
    logic last;
    logic eop;
    tag_t tag;
  } lane_beat_t;

  typedef struct {
    cplx_t phasor;
    index_t win_idx;
    logic last;
    tag_t tag;
  } lane_phasor_t;

  lane_beat_t lane_data[3][$];
  lane_phasor_t lane_phasor[3][$];
  lane_beat_t lane_expected[3][$];

  // Lane 1 data goes through the shared in driver and out monitor above
  always @(posedge clk) begin
    if (!rst_n || source_flush) begin
      in2_bus.valid <= 1'b0;
      in3_bus.valid <= 1'b0;
      phasor1_bus.valid <= 1'b0;
      phasor2_bus.valid <= 1'b0;
      phasor3_bus.valid <= 1'b0;
    end else begin
      if (in2_bus.valid && in2_bus.ready) void'(lane_data[1].pop_front());
      if (in3_bus.valid && in3_bus.ready) void'(lane_data[2].pop_front());
      if (phasor1_bus.valid && phasor1_bus.ready) void'(lane_phasor[0].pop_front());
      if (phasor2_bus.valid && phasor2_bus.ready) void'(lane_phasor[1].pop_front());
      if (phasor3_bus.valid && phasor3_bus.ready) void'(lane_phasor[2].pop_front());
      if (!in2_bus.valid || in2_bus.ready) begin
        in2_bus.valid <= lane_data[1].size() > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (lane_data[1].size() > 0) begin
          in2_bus.data[0] <= lane_data[1][0].data;
          in2_bus.last <= lane_data[1][0].last;
          in2_bus.eop <= lane_data[1][0].eop;
          in2_bus.tag <= lane_data[1][0].tag;
        end
      end
      if (!in3_bus.valid || in3_bus.ready) begin
        in3_bus.valid <= lane_data[2].size() > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (lane_data[2].size() > 0) begin
          in3_bus.data[0] <= lane_data[2][0].data;
          in3_bus.last <= lane_data[2][0].last;
          in3_bus.eop <= lane_data[2][0].eop;
          in3_bus.tag <= lane_data[2][0].tag;
        end
      end
      if (!phasor1_bus.valid || phasor1_bus.ready) begin
        phasor1_bus.valid <= lane_phasor[0].size() > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (lane_phasor[0].size() > 0) begin
          phasor1_bus.phasor[0] <= lane_phasor[0][0].phasor;
          phasor1_bus.phasor[1] <= random_cplx();
          phasor1_bus.win_idx[0] <= lane_phasor[0][0].win_idx;
          phasor1_bus.last <= lane_phasor[0][0].last;
          phasor1_bus.tag <= lane_phasor[0][0].tag;
        end
      end
      if (!phasor2_bus.valid || phasor2_bus.ready) begin
        phasor2_bus.valid <= lane_phasor[1].size() > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (lane_phasor[1].size() > 0) begin
          phasor2_bus.phasor[0] <= lane_phasor[1][0].phasor;
          phasor2_bus.phasor[1] <= random_cplx();
          phasor2_bus.win_idx[0] <= lane_phasor[1][0].win_idx;
          phasor2_bus.last <= lane_phasor[1][0].last;
          phasor2_bus.tag <= lane_phasor[1][0].tag;
        end
      end
      if (!phasor3_bus.valid || phasor3_bus.ready) begin
        phasor3_bus.valid <= lane_phasor[2].size() > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (lane_phasor[2].size() > 0) begin
          phasor3_bus.phasor[0] <= lane_phasor[2][0].phasor;
          phasor3_bus.phasor[1] <= random_cplx();
          phasor3_bus.win_idx[0] <= lane_phasor[2][0].win_idx;
          phasor3_bus.last <= lane_phasor[2][0].last;
          phasor3_bus.tag <= lane_phasor[2][0].tag;
        end
      end
    end
  end

  // Output monitors of lanes 2 and 3
  always @(posedge clk) begin
    if (!rst_n) begin
      out2_bus.ready <= 1'b0;
      out3_bus.ready <= 1'b0;
    end else if (BUILD == BUILD_CS) begin
      out2_bus.ready <= $urandom_range(0, 99) < out_ready_pct;
      out3_bus.ready <= $urandom_range(0, 99) < out_ready_pct;
      if (out2_bus.valid && out2_bus.ready && !drop_output)
        check_lane(2, out2_bus.data[0], out2_bus.last, out2_bus.eop, out2_bus.tag);
      if (out3_bus.valid && out3_bus.ready && !drop_output)
        check_lane(3, out3_bus.data[0], out3_bus.last, out3_bus.eop, out3_bus.tag);
    end
  end

  // The RD build never takes or gives a beat on the CS ports
  always @(posedge clk) begin
    if (BUILD == BUILD_RD && rst_n) begin
      if (in2_bus.ready || in3_bus.ready || out2_bus.valid || out3_bus.valid ||
          phasor1_bus.ready || phasor2_bus.ready || phasor3_bus.ready)
        idle_violations++;
    end
  end

  task automatic check_lane(int lane, cplx_t data, logic last, logic eop, tag_t tag);
    lane_beat_t want;
    if (lane_expected[lane-1].size() == 0) begin
      $display("ERROR: ", "unexpected beat on out%0d", lane);
      failed++;
      return;
    end
    want = lane_expected[lane-1].pop_front();
    if (data == want.data && last == want.last && eop == want.eop && tag == want.tag) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10)
        $display(
            "ERROR: ",
            "out%0d got %h last %b eop %b tag %h, expected %h last %b eop %b tag %h",
            lane,
            data,
            last,
            eop,
            tag,
            want.data,
            want.last,
            want.eop,
            want.tag
        );
    end
  endtask

  function automatic cplx_t model_scaled(fp32_t w, cplx_t p);
    cplx_t q;
    q.re = common_fp_mul(p.re, w);
    q.im = common_fp_mul(p.im, w);
    return q;
  endfunction

  // Pass T: N_r range window values, then N_p azimuth window values
  task automatic run_pass_t(int range_length, int azimuth_length);
    start_pass(PASS_T);
    for (int k = 0; k < range_length; k++) begin
      cplx_t value;
      value.re = random_fp();
      value.im = FP_ZERO;
      range_window[k] = value.re;
      send_beat(value, random_cplx(), k == range_length - 1, 1'b0, 8'h0);
    end
    for (int k = 0; k < azimuth_length; k++) begin
      cplx_t value;
      value.re = random_fp();
      value.im = FP_ZERO;
      azimuth_window[k] = value.re;
      send_beat(value, random_cplx(), k == azimuth_length - 1, k == azimuth_length - 1, 8'h1);
    end
    wait_idle();
  endtask

  // Pass S2: every lane gets its own lines. Window indices are random within
  // the tables, so every entry can be hit in any order.
  task automatic queue_s2(int length, int lines, int range_length, int azimuth_length,
                          logic with_expect);
    for (int line = 0; line < lines; line++) begin
      index_t bin_entry = index_t'($urandom_range(0, azimuth_length - 1));
      for (int k = 0; k < length; k++) begin
        logic last = k == length - 1;
        logic eop = last && line == lines - 1;
        tag_t tag = tag_t'(line);
        for (int lane = 0; lane < 3; lane++) begin
          lane_beat_t beat;
          lane_phasor_t phasor;
          cplx_t coeff;
          beat.data = random_cplx();
          beat.last = last;
          beat.eop = eop;
          beat.tag = tag;
          phasor.phasor = random_cplx();
          phasor.last = last;
          phasor.tag = tag;
          if (lane == 0) begin
            phasor.win_idx = index_t'($urandom_range(0, N - 1));
            coeff = phasor.phasor;
          end else if (lane == 1) begin
            phasor.win_idx = index_t'($urandom_range(0, range_length - 1));
            coeff = model_scaled(range_window[phasor.win_idx], phasor.phasor);
          end else begin
            phasor.win_idx = bin_entry;
            coeff = model_scaled(azimuth_window[phasor.win_idx], phasor.phasor);
          end
          lane_phasor[lane].push_back(phasor);
          if (lane == 0) begin
            expect_t want;
            want.data[0] = model_cmul(beat.data, coeff);
            want.data[1] = '0;
            want.two_lanes = 1'b1;
            want.last = last;
            want.eop = eop;
            want.tag = tag;
            if (with_expect) expected.push_back(want);
            send_beat(beat.data, random_cplx(), last, eop, tag);
          end else begin
            lane_beat_t want = beat;
            want.data = model_cmul(beat.data, coeff);
            if (with_expect) lane_expected[lane].push_back(want);
            lane_data[lane].push_back(beat);
          end
        end
      end
    end
  endtask

  function automatic int lanes_pending();
    return data_queue.size() + lane_data[1].size() + lane_data[2].size() +
        lane_phasor[0].size() + lane_phasor[1].size() + lane_phasor[2].size();
  endfunction

  task automatic run_pass_s2(int length, int lines, int range_length, int azimuth_length);
    int cycles = 0;
    start_pass(PASS_S2);
    queue_s2(length, lines, range_length, azimuth_length, 1'b1);
    while ((lanes_pending() != 0 || busy) && cycles < 400000) begin
      @(posedge clk);
      cycles++;
    end
    if (busy) begin
      $display("ERROR: ", "spmul still busy after S2");
      failed++;
    end
  endtask

  // Throughput at full rate: all three outputs over back-to-back lines
  task automatic measure_s2_rate(int length, int lines, int range_length, int azimuth_length);
    int first_cycle = -1;
    int cycle = 0;
    int beats = 0;
    real rate;
    start_pass(PASS_S2);
    queue_s2(length, lines, range_length, azimuth_length, 1'b1);
    while ((lanes_pending() != 0 || busy) && cycle < 400000) begin
      @(posedge clk);
      cycle++;
      if (out3_bus.valid && out3_bus.ready) begin
        if (first_cycle < 0) first_cycle = cycle;
        beats++;
      end
    end
    rate = real'(beats) / real'(cycle - first_cycle + 1);
    $display("spmul: S2 rate %0.3f samples per cycle per lane over %0d samples", rate, beats);
    if (rate < 0.99) begin
      $display("ERROR: ", "S2 rate below one sample per cycle");
      failed++;
    end
  endtask

  task automatic flush_lanes();
    data_queue.delete();
    for (int lane = 0; lane < 3; lane++) begin
      lane_data[lane].delete();
      lane_phasor[lane].delete();
      lane_expected[lane].delete();
    end
    expected.delete();
  endtask

  // Stop in the middle of S2, with beats in every lane
  task automatic run_s2_stop(int length);
    drop_output = 1'b1;
    start_pass(PASS_S2);
    queue_s2(length, 4, N, 1024, 1'b0);
    repeat (length) @(posedge clk);
    source_flush = 1'b1;
    stop_pass();
    flush_lanes();
    repeat (4) @(posedge clk);
    source_flush = 1'b0;
    if (busy || out_bus.valid || out2_bus.valid || out3_bus.valid) begin
      $display("ERROR: ", "busy or output valid after stop in S2");
      failed++;
    end else begin
      passed++;
    end
    drop_output = 1'b0;
  endtask

  // Reset in the middle of S2, then check nothing is taken in the first cycle
  task automatic run_s2_reset(int length);
    drop_output = 1'b1;
    start_pass(PASS_S2);
    queue_s2(length, 4, N, 1024, 1'b0);
    repeat (length) @(posedge clk);
    rst_n <= 1'b0;
    pass_bus.ctl <= '0;
    @(posedge clk);
    flush_lanes();
    @(posedge clk);
    if (busy || in_bus.ready || out_bus.valid || out2_bus.valid || out3_bus.valid) begin
      $display("ERROR: ", "a port is active in reset");
      failed++;
    end
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (busy || in_bus.ready || in2_bus.ready || in3_bus.ready || out_bus.valid ||
        out2_bus.valid || out3_bus.valid) begin
      $display("ERROR: ", "a port is active in the first cycle after reset");
      failed++;
    end else begin
      passed++;
    end
    drop_output = 1'b0;
  endtask

  task automatic check_lanes_drained();
    repeat (50) @(posedge clk);
    for (int lane = 1; lane < 3; lane++) begin
      if (lane_expected[lane].size() != 0) begin
        $display("ERROR: ", "%0d beats never came out of lane %0d", lane_expected[lane].size(),
                 lane + 1);
        failed += lane_expected[lane].size();
        lane_expected[lane].delete();
      end
    end
    check_drained();
  endtask

  task automatic run_cs();
    out_ready_pct = 70;
    in_valid_pct  = 80;
    run_pass_t(N, 1024);
    run_pass_s2(256, 6, N, 1024);
    check_lanes_drained();

    out_ready_pct = 30;
    in_valid_pct  = 95;
    run_pass_s2(300, 3, N, 1024);
    check_lanes_drained();

    out_ready_pct = 100;
    in_valid_pct  = 100;
    measure_s2_rate(1024, 4, N, 1024);
    check_lanes_drained();

    out_ready_pct = 60;
    in_valid_pct  = 70;
    run_s2_stop(200);
    run_pass_s2(256, 2, N, 1024);
    check_lanes_drained();

    // Stop with every lane output held by backpressure, so the lanes drop
    // valid beats that were never taken
    out_ready_pct = 0;
    run_s2_stop(200);
    out_ready_pct = 60;
    run_pass_s2(256, 2, N, 1024);
    check_lanes_drained();

    run_s2_reset(300);
    run_pass_t(512, 256);
    run_pass_s2(512, 2, 512, 256);
    check_lanes_drained();
  endtask
