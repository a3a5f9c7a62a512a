// CS build: the three chirp scaling phase streams of pass S2

  import "DPI-C" function void ref_cs_bin(
    input int unsigned slot,
    input int unsigned bin,
    input int unsigned log2_np,
    input int unsigned log2_nr,
    input int unsigned chirp_len,
    input int unsigned geo[32]
  );
  import "DPI-C" function int unsigned ref_cs_win_idx(input int unsigned slot);
  import "DPI-C" function int unsigned ref_cs_saturated(input int unsigned slot);
  import "DPI-C" function longint unsigned ref_cs_phase(
    input int unsigned slot,
    input int unsigned kind,
    input int unsigned index
  );

  typedef struct {
    int log2_nr;
    int log2_np;
    int chirp_len;
    int unsigned geo[32];
  } cs_job_t;

  int cs_ready_pct[3] = '{70, 70, 70};
  int cs_open_delay[3] = '{0, 0, 0};
  int cs_waits[3];
  int cs_beats;
  logic [2:0] cs_take;
  int cs_received[3];
  int cs_first[3];
  int cs_last[3];
  int cs_cycle;
  int idle_violations = 0;
  cs_job_t cs_job;
  bit cs_checking = 1'b0;
  int cs_saturated_bins;

  assign phasor1_bus.ready = cs_take[0];
  assign phasor2_bus.ready = cs_take[1];
  assign phasor3_bus.ready = cs_take[2];

  function automatic longint unsigned to_fixed(real value, int fraction);
    return longint'(value * (2.0 ** fraction));
  endfunction

  // Words of the geometry words table from physical values, the way
  // firmware would form them. R_ref is placed ref_cell cells beyond R_0.
  function automatic cs_job_t make_cs_job(int log2_nr, int log2_np, int chirp_len, real lambda,
                                          real velocity, real prf, real fs, real range0,
                                          real bandwidth, real nu_c, int ambig, real ref_cell);
    cs_job_t job;
    real dr = 299792458.0 / (2.0 * fs);
    real rate = bandwidth / (chirp_len / fs);
    real a = rate / (2.0 * fs * fs);
    real f_ref = (ambig + nu_c) * prf;
    real x_ref = (lambda * f_ref / (2.0 * velocity)) ** 2;
    real d_ref = $sqrt(1.0 - x_ref);
    real r_ref = range0 + ref_cell * dr;
    longint unsigned word;
    job.log2_nr = log2_nr;
    job.log2_np = log2_np;
    job.chirp_len = chirp_len;
    foreach (job.geo[i]) job.geo[i] = 0;
    word = to_fixed(a, 64);
    {job.geo[1], job.geo[0]} = word;
    job.geo[2] = 32'(to_fixed(lambda * prf / (2.0 * velocity), 32));
    job.geo[3] = 32'(to_fixed(nu_c, 32));
    job.geo[4] = 32'(ambig);
    {job.geo[6], job.geo[5]} = to_fixed(2.0 * range0 / lambda, 32);
    {job.geo[8], job.geo[7]} = to_fixed(2.0 * dr / lambda, 32);
    {job.geo[10], job.geo[9]} = to_fixed(range0 / dr, 32);
    {job.geo[12], job.geo[11]} = to_fixed(x_ref / (1.0 + d_ref), 64);
    {job.geo[14], job.geo[13]} = to_fixed(1.0 / d_ref - 1.0, 64);
    {job.geo[16], job.geo[15]} = to_fixed(r_ref / dr, 32);
    {job.geo[18], job.geo[17]} = to_fixed(a * (r_ref / dr) * (lambda / dr), 48);
    {job.geo[20], job.geo[19]} = to_fixed(1.0 / (4.0 * a), 48);
    return job;
  endfunction

  // Per-lane sinks, each with its own backpressure. A lane with an opening
  // delay takes nothing until that many cycles after the first Φ1 phasor,
  // as the FFTs between the multiplies of the S2 chain hold their streams back.
  always @(posedge clk) begin
    if (!rst_n) begin
      cs_take <= '0;
    end else if (BUILD == BUILD_CS) begin
      for (int lane = 0; lane < 3; lane++) begin
        cs_take[lane] <= $urandom_range(0, 99) < cs_ready_pct[lane] &&
            (cs_open_delay[lane] == 0 ||
             cs_received[0] > 0 && cs_cycle - cs_first[0] >= cs_open_delay[lane]);
      end
    end
  end

  // Start to done of the engine inside the unit
  int cs_engine_cycles = 0;

`ifndef GLS_UNIT_LOG2_N
  if (BUILD == BUILD_CS) begin : g_cs_probe
    int engine_first = 0;

    always @(posedge clk) begin
      if (dut.g_cs.u_cs.engine_start) engine_first <= cs_cycle;
      if (dut.g_cs.u_cs.engine_done && cs_cycle - engine_first + 1 > cs_engine_cycles) begin
        cs_engine_cycles <= cs_cycle - engine_first + 1;
      end
    end
  end
`endif

  always @(posedge clk) begin
    cs_cycle <= cs_cycle + 1;
    if (rst_n && cs_checking) begin
      // A cycle between the first and the last phasor of a lane in which its
      // sink would take a phasor and none is offered
      if (cs_take[0] && cs_received[0] > 0 && cs_received[0] < cs_beats && !phasor1_bus.valid)
        cs_waits[0]++;
      if (cs_take[1] && cs_received[1] > 0 && cs_received[1] < cs_beats && !phasor2_bus.valid)
        cs_waits[1]++;
      if (cs_take[2] && cs_received[2] > 0 && cs_received[2] < cs_beats && !phasor3_bus.valid)
        cs_waits[2]++;

      if (phasor1_bus.valid && phasor1_bus.ready) check_cs_beat(0, phasor1_bus.phasor[0],
                                                              phasor1_bus.win_idx[0],
                                                              phasor1_bus.last, phasor1_bus.tag);
      if (phasor2_bus.valid && phasor2_bus.ready) check_cs_beat(1, phasor2_bus.phasor[0],
                                                              phasor2_bus.win_idx[0],
                                                              phasor2_bus.last, phasor2_bus.tag);
      if (phasor3_bus.valid && phasor3_bus.ready) check_cs_beat(2, phasor3_bus.phasor[0],
                                                              phasor3_bus.win_idx[0],
                                                              phasor3_bus.last, phasor3_bus.tag);
    end
  end

  // The RD build never offers a beat on the CS ports
  always @(posedge clk) begin
    if (BUILD == BUILD_RD && rst_n && (phasor1_bus.valid || phasor2_bus.valid || phasor3_bus.valid))
      idle_violations++;
  end

  // The CS build has no pass R or C, so it never offers a chirp sample, a
  // pass C phasor or a shift word
  int rd_port_violations = 0;

  always @(posedge clk) begin
    if (BUILD == BUILD_CS && rst_n && (chirp_bus.valid || phasor_bus.valid || shift_bus.valid))
      rd_port_violations++;
  end

  task automatic check_cs_beat(int lane, cplx_t phasor, index_t win_idx, logic last, tag_t tag);
    int line_len = 1 << cs_job.log2_nr;
    int bin = cs_received[lane] / line_len;
    int sample = cs_received[lane] % line_len;
    int unsigned cos_word;
    int unsigned sin_word;
    longint unsigned phase;
    index_t want_idx;
    bit ok;
    if (sample == 0) begin
      ref_cs_bin(lane, bin, cs_job.log2_np, cs_job.log2_nr, cs_job.chirp_len, cs_job.geo);
      if (lane == 0 && ref_cs_saturated(lane) != 0) cs_saturated_bins++;
    end
    phase = ref_cs_phase(lane, lane + 1, sample);
    ref_sincos(32'(phase >> 32), cos_word, sin_word);
    unique case (lane)
      0: want_idx = '0;
      1: want_idx = index_t'((sample + line_len / 2) % line_len);
      default: want_idx = index_t'(ref_cs_win_idx(lane));
    endcase
    ok = bin < (1 << cs_job.log2_np) && phasor.re == cos_word && phasor.im == sin_word &&
        win_idx == want_idx && last == (sample == line_len - 1) && tag == tag_t'(bin);
    if (cs_received[lane] == 0) cs_first[lane] = cs_cycle;
    cs_last[lane] = cs_cycle;
    check(ok, $sformatf(
          "phase %0d bin %0d sample %0d: got %h idx %0d last %b tag %h, expected %h%h idx %0d",
          lane + 1,
          bin,
          sample,
          phasor,
          win_idx,
          last,
          tag,
          sin_word,
          cos_word,
          want_idx
          ));
    cs_received[lane]++;
  endtask

  function automatic job_prm_t cs_prm(cs_job_t job);
    job_prm_t prm = '0;
    prm.mode = MODE_CS;
    prm.log2_nr = log2n_t'(job.log2_nr);
    prm.log2_np = log2n_t'(job.log2_np);
    prm.chirp_len = 15'(job.chirp_len);
    for (int word = 0; word < 32; word++) prm.geo[word] = job.geo[word];
    return prm;
  endfunction

  // Whole pass S2, or a stop or reset after stop_after phasors of lane 1
  task automatic test_pass_s2(cs_job_t job, int stop_after, bit with_reset, output real rate);
    int line_len = 1 << job.log2_nr;
    int beats = line_len << job.log2_np;
    int cycles = 0;
    cs_job = job;
    cs_beats = beats;
    cs_received = '{0, 0, 0};
    cs_waits = '{0, 0, 0};
    cs_checking = 1'b1;
    start_pass(PASS_S2, cs_prm(job));
    while ((cs_received[0] < beats || cs_received[1] < beats || cs_received[2] < beats) &&
           cycles < 20 * beats + 20000) begin
      @(posedge clk);
      cycles++;
      if (stop_after > 0 && cs_received[0] >= stop_after) begin
        if (with_reset) begin
          rst_n <= 1'b0;
          pass_bus.ctl <= '0;
          repeat (2) @(posedge clk);
          check(!busy && !phasor1_bus.valid && !phasor2_bus.valid && !phasor3_bus.valid,
                "phgen active in reset");
          rst_n <= 1'b1;
          @(posedge clk);
          check(!busy && !phasor1_bus.valid && !phasor2_bus.valid && !phasor3_bus.valid,
                "phgen active in the first cycle after reset");
        end else begin
          pass_bus.ctl.stop <= 1'b1;
          @(posedge clk);
          pass_bus.ctl.stop <= 1'b0;
          repeat (3) @(posedge clk);
          check(!busy && !phasor1_bus.valid && !phasor2_bus.valid && !phasor3_bus.valid,
                "phgen still active after stop in S2");
        end
        cs_checking = 1'b0;
        return;
      end
    end
    repeat (3) @(posedge clk);
    check(cs_received[0] == beats && cs_received[1] == beats && cs_received[2] == beats && !busy,
          $sformatf(
          "S2 ended after %0d, %0d and %0d of %0d beats",
          cs_received[0],
          cs_received[1],
          cs_received[2],
          beats
          ));
    rate = real'(beats) / real'(cs_last[0] - cs_first[0] + 1);
    for (int lane = 1; lane < 3; lane++) begin
      real lane_rate = real'(beats) / real'(cs_last[lane] - cs_first[lane] + 1);
      if (lane_rate < rate) rate = lane_rate;
    end
    cs_checking = 1'b0;
  endtask

  task automatic run_cs();
    cs_job_t job;
    real rate;

    // The worked example of the specification, bins on both sides of the centroid
    job = make_cs_job(10, 4, 512, 0.0555, 7100.0, 1700.0, 60.0e6, 850.0e3, 30.0e6, 0.25, 3,
                      512.0);
    test_pass_s2(job, 0, 1'b0, rate);

    // Centroid just below +PRF/2 with ambiguity 2, high squint, down-chirp
    cs_ready_pct = '{50, 80, 30};
    job = make_cs_job(9, 5, 128, 0.031, 7400.0, 3900.0, 120.0e6, 620.0e3, -45.0e6,
                      0.5 - 1.0 / 1048576.0, 2, 200.0);
    test_pass_s2(job, 0, 1'b0, rate);

    // Centroid at -PRF/2 with ambiguity -3
    job = make_cs_job(8, 6, 64, 0.24, 7000.0, 1200.0, 30.0e6, 900.0e3, 15.0e6, -0.5, -3, 90.0);
    test_pass_s2(job, 0, 1'b0, rate);

    // Full rate at the smallest lines, which may wait on geometry
    cs_ready_pct = '{100, 100, 100};
    job = make_cs_job(8, 6, 128, 0.0555, 7100.0, 1700.0, 60.0e6, 850.0e3, 30.0e6, 0.1, 0, 128.0);
    test_pass_s2(job, 0, 1'b0, rate);
    $display("pass S2 at N_r 256: at least %0.4f phasors per cycle on every phase, waits %0d %0d %0d",
             rate, cs_waits[0], cs_waits[1], cs_waits[2]);

    // Smallest full-rate size, N_r = 1,024 with the fewest pulses. The Φ2
    // and Φ3 sinks open about one and two lip_fft latencies (2,122 cycles at
    // 1,024 points) plus a multiply after Φ1.
    cs_open_delay = '{0, 2150, 4300};
    cs_engine_cycles = 0;
    job = make_cs_job(10, 8, 512, 0.0555, 7100.0, 1700.0, 60.0e6, 850.0e3, 30.0e6, 0.15, 0, 256.0);
    test_pass_s2(job, 0, 1'b0, rate);
    cs_open_delay = '{0, 0, 0};
    $display("pass S2 at N_r 1024: at least %0.4f phasors per cycle on every phase, waits %0d %0d %0d",
             rate, cs_waits[0], cs_waits[1], cs_waits[2]);
    $display("pass S2 at N_r 1024: engine at most %0d cycles a bin from start to done",
             cs_engine_cycles);
    check(cs_waits[0] == 0 && cs_waits[1] == 0 && cs_waits[2] == 0, $sformatf(
          "pass S2 at N_r 1024 waited %0d, %0d and %0d cycles on geometry",
          cs_waits[0],
          cs_waits[1],
          cs_waits[2]
          ));
    check(rate > 0.9999, $sformatf("pass S2 rate %0.4f at N_r 1024", rate));

    // One 16,384-sample line per bin
    cs_ready_pct = '{90, 90, 90};
    job = make_cs_job(14, 1, 4096, 0.0555, 7100.0, 1700.0, 60.0e6, 850.0e3, 30.0e6, 0.3, 1,
                      8192.0);
    test_pass_s2(job, 0, 1'b0, rate);

    // Stop and reset in the middle of the pass, each followed by a full pass
    cs_ready_pct = '{60, 70, 80};
    job = make_cs_job(9, 4, 128, 0.0555, 7100.0, 1700.0, 60.0e6, 850.0e3, 30.0e6, 0.2, 0, 256.0);
    test_pass_s2(job, 1500, 1'b0, rate);
    test_pass_s2(job, 0, 1'b0, rate);
    test_pass_s2(job, 2100, 1'b1, rate);
    test_pass_s2(job, 0, 1'b0, rate);

    // Words beyond what firmware would load: a steep chirp, no reference
    // term in alpha and a large G, so that M reaches U in the upper bins
    // and P1 saturates there
    cs_ready_pct = '{80, 80, 80};
    job = make_cs_job(8, 4, 64, 0.0555, 7100.0, 1700.0, 60.0e6, 850.0e3, 30.0e6, 0.4, 1, 64.0);
    {job.geo[1], job.geo[0]} = to_fixed(0.45, 64);
    job.geo[2] = 32'(to_fixed(0.42, 32));
    {job.geo[12], job.geo[11]} = 64'd0;
    {job.geo[18], job.geo[17]} = to_fixed(0.35, 48);
    cs_saturated_bins = 0;
    test_pass_s2(job, 0, 1'b0, rate);
    $display("pass S2: %0d of 16 bins with P1 saturated", cs_saturated_bins);
    check(cs_saturated_bins > 0 && cs_saturated_bins < 16, $sformatf(
          "pass S2: %0d of 16 bins with P1 saturated", cs_saturated_bins));

    check(rd_port_violations == 0, $sformatf(
          "RD ports active in the CS build in %0d cycles", rd_port_violations));
  endtask
