// lip_route with the two FFT inputs ready independently, in passes B and D
// and, in the CS build, in the CS chains
`include "dv/unit/common/tb_watchdog.svh"

module tb_route #(
    parameter int BUILD = BUILD_RD
);
  import lip_pkg::*;

  localparam int BEATS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int checks = 0;
  int lane_errors = 0;

  always #1 clk = ~clk;

  lip_pass_if pass_bus ();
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
  fft_cfg_t fft0_cfg;
  fft_cfg_t fft1_cfg;

  lip_route #(
      .BUILD(BUILD)
  ) u_dut (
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

  // Stimulus and stand-ins for the FFTs, which return what they took
  cplx_t sent0[$];
  cplx_t sent1[$];
  cplx_t took0[$];
  cplx_t took1[$];
  cplx_t back0[$];
  cplx_t back1[$];
  cplx_t pairs0[$];
  cplx_t pairs1[$];
  int sent;
  int ready_pct0;
  int ready_pct1;

  // Pass R stand-in for phgen: takes the table stream and returns each
  // sample, marked, as the chirp
  cplx_t table_took[$];
  int chirp_back;

  always_ff @(posedge clk) begin
    phgen_table.ready <= rst_n && $urandom_range(99) < 70;
    if (rst_n && phgen_table.valid && phgen_table.ready) table_took.push_back(phgen_table.data[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phgen_chirp.valid <= 1'b0;
      chirp_back <= 0;
    end else begin
      if (phgen_chirp.valid && phgen_chirp.ready) phgen_chirp.valid <= 1'b0;
      if ((!phgen_chirp.valid || phgen_chirp.ready) && table_took.size() > chirp_back &&
          $urandom_range(99) < 70) begin
        phgen_chirp.valid <= 1'b1;
        phgen_chirp.data[0] <= marked(table_took[chirp_back], 3);
        chirp_back <= chirp_back + 1;
      end
    end
  end

  assign phgen_chirp.last = 1'b0;
  assign phgen_chirp.eop = 1'b0;
  assign phgen_chirp.tag = '0;

  // Pass C stand-ins. Each returns what it took, in order and with its own
  // gaps, with the data changed so that a skipped stage shows.
  typedef struct packed {
    cplx_t [1:0] data;
    logic last;
    logic eop;
    tag_t tag;
  } beat_t;

  beat_t c_sent[$];
  beat_t c_rcmc_took[$];
  beat_t c_spmul_took[$];
  beat_t c_written[$];
  int c_rcmc_back;
  int c_spmul_back;
  int stray;

  function automatic beat_t rcmc_change(beat_t beat);
    beat.data[0].im = ~beat.data[0].im;
    return beat;
  endfunction

  function automatic beat_t spmul_change(beat_t beat);
    beat.data[1].re = beat.data[1].re ^ 32'h5A5A_0000;
    return beat;
  endfunction

  // CS multiplier lane stand-ins, each flipping its own bit of the imaginary
  // part so that the order of the chain shows in the result
  cplx_t mul_took[3][$];
  int mul_back[3];
  int mul_drive;

  function automatic cplx_t marked(cplx_t x, int lane);
    return '{re: x.re, im: x.im ^ (32'd1 << (8 + lane))};
  endfunction

  // Lane 0 of the multiplier serves pass C in the RD build and S2 in the CS build
  always_ff @(posedge clk) begin
    rcmc_in.ready <= rst_n && $urandom_range(99) < ready_pct0;
    if (pass_bus.ctl.pass == PASS_C) begin
      spmul_in.ready <= rst_n && $urandom_range(99) < ready_pct1;
    end else begin
      spmul_in.ready <= rst_n && mul_drive != 0 && $urandom_range(99) < 70;
    end
    spmul_in2.ready <= rst_n && mul_drive != 0 && $urandom_range(99) < 70;
    spmul_in3.ready <= rst_n && mul_drive != 0 && $urandom_range(99) < 70;
    if (rst_n && rcmc_in.valid && rcmc_in.ready) begin
      c_rcmc_took.push_back('{rcmc_in.data, rcmc_in.last, rcmc_in.eop, rcmc_in.tag});
    end
    if (rst_n && spmul_in.valid && spmul_in.ready) begin
      if (pass_bus.ctl.pass == PASS_C) begin
        c_spmul_took.push_back('{spmul_in.data, spmul_in.last, spmul_in.eop, spmul_in.tag});
      end else begin
        mul_took[0].push_back(spmul_in.data[0]);
      end
    end
    if (rst_n && spmul_in2.valid && spmul_in2.ready) mul_took[1].push_back(spmul_in2.data[0]);
    if (rst_n && spmul_in3.valid && spmul_in3.ready) mul_took[2].push_back(spmul_in3.data[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcmc_out.valid <= 1'b0;
      spmul_out.valid <= 1'b0;
      spmul_out2.valid <= 1'b0;
      spmul_out3.valid <= 1'b0;
      c_rcmc_back <= 0;
      c_spmul_back <= 0;
      mul_back <= '{0, 0, 0};
    end else begin
      automatic int rcmc_back = c_rcmc_back;
      automatic int spmul_back = c_spmul_back;
      if (rcmc_out.valid && rcmc_out.ready) rcmc_out.valid <= 1'b0;
      if (spmul_out.valid && spmul_out.ready) spmul_out.valid <= 1'b0;
      if (spmul_out2.valid && spmul_out2.ready) spmul_out2.valid <= 1'b0;
      if (spmul_out3.valid && spmul_out3.ready) spmul_out3.valid <= 1'b0;
      if ((!rcmc_out.valid || rcmc_out.ready) && c_rcmc_took.size() > rcmc_back &&
          $urandom_range(99) < 70) begin
        automatic beat_t beat = rcmc_change(c_rcmc_took[rcmc_back]);
        rcmc_out.valid <= 1'b1;
        {rcmc_out.data, rcmc_out.last, rcmc_out.eop, rcmc_out.tag} <= beat;
        c_rcmc_back <= rcmc_back + 1;
      end
      if ((!spmul_out.valid || spmul_out.ready) && c_spmul_took.size() > spmul_back &&
          $urandom_range(99) < 70) begin
        automatic beat_t beat = spmul_change(c_spmul_took[spmul_back]);
        spmul_out.valid <= 1'b1;
        {spmul_out.data, spmul_out.last, spmul_out.eop, spmul_out.tag} <= beat;
        c_spmul_back <= spmul_back + 1;
      end else if ((!spmul_out.valid || spmul_out.ready) && mul_took[0].size() > mul_back[0] &&
                   $urandom_range(99) < 70) begin
        spmul_out.valid <= 1'b1;
        spmul_out.data  <= {cplx_t'(0), marked(mul_took[0][mul_back[0]], 0)};
        spmul_out.last  <= 1'b0;
        spmul_out.eop   <= 1'b0;
        spmul_out.tag   <= '0;
        mul_back[0] <= mul_back[0] + 1;
      end
      if ((!spmul_out2.valid || spmul_out2.ready) && mul_took[1].size() > mul_back[1] &&
          $urandom_range(99) < 70) begin
        spmul_out2.valid <= 1'b1;
        spmul_out2.data[0] <= marked(mul_took[1][mul_back[1]], 1);
        mul_back[1] <= mul_back[1] + 1;
      end
      if ((!spmul_out3.valid || spmul_out3.ready) && mul_took[2].size() > mul_back[2] &&
          $urandom_range(99) < 70) begin
        spmul_out3.valid <= 1'b1;
        spmul_out3.data[0] <= marked(mul_took[2][mul_back[2]], 2);
        mul_back[2] <= mul_back[2] + 1;
      end
    end
  end

  assign spmul_out2.last = 1'b0;
  assign spmul_out2.eop  = 1'b0;
  assign spmul_out2.tag  = '0;
  assign spmul_out3.last = 1'b0;
  assign spmul_out3.eop  = 1'b0;
  assign spmul_out3.tag  = '0;

  // Lanes two and three: never in the RD build, only in pass S2 of the CS build
  always_ff @(posedge clk) begin
    if (rst_n && BUILD == BUILD_RD && (spmul_in2.valid || spmul_in3.valid)) begin
      lane_errors <= lane_errors + 1;
      $display("FAIL RD build drives a CS multiplier lane");
    end else if (rst_n && BUILD == BUILD_CS && pass_bus.ctl.pass != PASS_S2 &&
                 (spmul_in2.valid || spmul_in3.valid)) begin
      lane_errors <= lane_errors + 1;
      $display("FAIL CS build drives a second or third multiplier lane outside pass S2");
    end
  end

  // Streams that pass C must leave alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray <= 0;
    end else if (pass_bus.ctl.pass == PASS_C) begin
      if (fft0_in.valid || fft1_in.valid || out_in.valid || phgen_table.valid ||
          fft0_out.ready || fft1_out.ready || phgen_chirp.ready) begin
        stray <= stray + 1;
      end
    end
  end

  function automatic cplx_t sample(int index, int lane);
    return '{re: 32'(index), im: 32'(lane)};
  endfunction

  // Source on the corner-turn read stream, valid held until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ct_rd.valid <= 1'b0;
      sent <= 0;
    end else if (!ct_rd.valid || ct_rd.ready) begin
      if (ct_rd.valid) begin
        sent0.push_back(ct_rd.data[0]);
        sent1.push_back(ct_rd.data[1]);
        c_sent.push_back('{ct_rd.data, ct_rd.last, ct_rd.eop, ct_rd.tag});
      end
      if (sent < BEATS && $urandom_range(99) < 80) begin
        ct_rd.valid <= 1'b1;
        ct_rd.data <= {sample(sent, 1), sample(sent, 0)};
        ct_rd.last <= (sent % 256) == 255;
        ct_rd.eop <= sent == BEATS - 1;
        ct_rd.tag <= tag_t'(sent / 256);
        sent <= sent + 1;
      end else begin
        ct_rd.valid <= 1'b0;
      end
    end
  end

  // FFT inputs take beats with their own random ready
  always_ff @(posedge clk) begin
    fft0_in.ready <= rst_n && $urandom_range(99) < ready_pct0;
    fft1_in.ready <= rst_n && $urandom_range(99) < ready_pct1;
    if (rst_n && fft0_in.valid && fft0_in.ready) took0.push_back(fft0_in.data[0]);
    if (rst_n && fft1_in.valid && fft1_in.ready) took1.push_back(fft1_in.data[0]);
  end

  // FFT outputs return the samples in order, each with its own gaps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft0_out.valid <= 1'b0;
      fft1_out.valid <= 1'b0;
    end else begin
      if (fft0_out.valid && fft0_out.ready) fft0_out.valid <= 1'b0;
      if (fft1_out.valid && fft1_out.ready) fft1_out.valid <= 1'b0;
      if ((!fft0_out.valid || fft0_out.ready) && took0.size() > back0.size() &&
          $urandom_range(99) < 70) begin
        fft0_out.valid <= 1'b1;
        fft0_out.data[0] <= took0[back0.size()];
        fft0_out.last <= 1'b0;
        fft0_out.eop <= 1'b0;
        fft0_out.tag <= '0;
        back0.push_back(took0[back0.size()]);
      end
      if ((!fft1_out.valid || fft1_out.ready) && took1.size() > back1.size() &&
          $urandom_range(99) < 70) begin
        fft1_out.valid <= 1'b1;
        fft1_out.data[0] <= took1[back1.size()];
        fft1_out.last <= 1'b0;
        fft1_out.eop <= 1'b0;
        fft1_out.tag <= '0;
        back1.push_back(took1[back1.size()]);
      end
    end
  end

  // Sinks of the joined stream
  logic sink_ready;
  always_ff @(posedge clk) sink_ready <= $urandom_range(99) < 75;
  assign ct_wr.ready = sink_ready;
  assign out_in.ready = sink_ready;

  int ct_wr_beats;
  int out_beats;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ct_wr_beats <= 0;
      out_beats <= 0;
    end else begin
      if (ct_wr.valid && ct_wr.ready) ct_wr_beats <= ct_wr_beats + 1;
      if (out_in.valid && out_in.ready) out_beats <= out_beats + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && ct_wr.valid && ct_wr.ready) begin
      pairs0.push_back(ct_wr.data[0]);
      pairs1.push_back(ct_wr.data[1]);
      c_written.push_back('{ct_wr.data, ct_wr.last, ct_wr.eop, ct_wr.tag});
    end
    if (rst_n && out_in.valid && out_in.ready) begin
      pairs0.push_back(out_in.data[0]);
      pairs1.push_back(out_in.data[1]);
    end
  end

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %s", what);
    end
  endtask

  // Reset the route, clear every record and start one pass
  task automatic start_pass(pass_t pass_type, int pct0, int pct1, log2n_t log2_nr, log2n_t log2_np);
    foreach (mul_took[i]) mul_took[i].delete();
    table_took.delete();
    sent0.delete();
    sent1.delete();
    took0.delete();
    took1.delete();
    back0.delete();
    back1.delete();
    pairs0.delete();
    pairs1.delete();
    c_sent.delete();
    c_rcmc_took.delete();
    c_spmul_took.delete();
    c_written.delete();
    ready_pct0 = pct0;
    ready_pct1 = pct1;
    rst_n = 1'b0;
    pass_bus.ctl = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    pass_bus.ctl.pass <= pass_type;
    pass_bus.ctl.prm.log2_nr <= log2_nr;
    pass_bus.ctl.prm.log2_np <= log2_np;
    pass_bus.ctl.start <= 1'b1;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
  endtask

  task automatic run_pass(pass_t pass_type, int pct0, int pct1);
    mul_drive = 0;
    start_pass(pass_type, pct0, pct1, 4'd0, 4'd8);
    repeat (40 * BEATS) begin
      @(posedge clk);
      if (pairs0.size() == BEATS) break;
    end
    repeat (10) @(posedge clk);

    // Each FFT saw its own lane exactly once and in order
    check(took0.size() == BEATS && took1.size() == BEATS, $sformatf(
          "%s: FFTs took %0d and %0d beats of %0d", pass_type.name(), took0.size(),
          took1.size(), BEATS));
    check(took0 == sent0, $sformatf("%s: FFT0 input differs from lane 0", pass_type.name()));
    check(took1 == sent1, $sformatf("%s: FFT1 input differs from lane 1", pass_type.name()));
    check(pairs0 == sent0 && pairs1 == sent1, $sformatf(
          "%s: joined stream differs from the lanes sent", pass_type.name()));
    check(fft0_cfg.log2_n == 4'd8 && fft0_cfg.inverse == (pass_type inside {PASS_D, PASS_S3}) &&
          fft1_cfg.log2_n == 4'd8 && fft1_cfg.inverse == (pass_type inside {PASS_D, PASS_S3}),
          $sformatf("%s: FFT configuration", pass_type.name()));
    check(pass_type inside {PASS_B, PASS_S1} ? out_beats == 0 : ct_wr_beats == 0, $sformatf(
          "%s: joined stream went to the wrong sink", pass_type.name()));
  endtask

  // Passes T and S2, through the multiplier lanes
  task automatic run_chain(pass_t pass_type, int pct0, int pct1);
    int beats;
    mul_drive = 1;
    start_pass(pass_type, pct0, pct1, 4'd9, 4'd8);
    repeat (60 * BEATS) begin
      @(posedge clk);
      if (pass_type == PASS_T ? mul_took[0].size() == BEATS : pairs0.size() == BEATS) break;
    end
    repeat (10) @(posedge clk);

    check(mul_took[0] == sent0, $sformatf("%s: lane 1 input differs from the read stream",
                                          pass_type.name()));
    if (pass_type == PASS_T) begin
      check(took0.size() == 0 && took1.size() == 0 && pairs0.size() == 0, "T: stray beats");
    end else begin
      beats = 0;
      for (int i = 0; i < BEATS && i < sent0.size() && i < pairs0.size(); i++) begin
        if (took0[i] == marked(sent0[i], 0) && mul_took[1][i] == took0[i] &&
            took1[i] == marked(mul_took[1][i], 1) && mul_took[2][i] == took1[i] &&
            pairs0[i] == marked(mul_took[2][i], 2)) begin
          beats++;
        end
      end
      check(beats == BEATS, $sformatf("S2: %0d of %0d beats went through the chain in order",
                                      beats, BEATS));
      check(fft0_cfg.log2_n == 4'd9 && !fft0_cfg.inverse && fft1_cfg.log2_n == 4'd9 &&
            fft1_cfg.inverse, "S2: FFT configuration");
      check(out_beats == 0, "S2: beats reached the output");
    end
  endtask

  // Pass R, the table to phgen and the chirp through FFT0 into the multiplier
  task automatic run_reference(int pct0);
    int beats;
    mul_drive = 1;
    start_pass(PASS_R, pct0, 100, 4'd9, 4'd8);
    repeat (60 * BEATS) begin
      @(posedge clk);
      if (mul_took[0].size() == BEATS) break;
    end
    repeat (10) @(posedge clk);

    check(table_took == sent0, "R: phgen table input differs from lane 0");
    beats = 0;
    for (int i = 0; i < BEATS && i < table_took.size() && i < mul_took[0].size(); i++) begin
      if (took0[i] == marked(table_took[i], 3) && mul_took[0][i] == took0[i]) beats++;
    end
    check(beats == BEATS, $sformatf("R: %0d of %0d beats went through the chain in order",
                                    beats, BEATS));
    check(fft0_cfg.log2_n == 4'd9 && !fft0_cfg.inverse, "R: FFT configuration");
    check(took1.size() == 0 && pairs0.size() == 0, "R: beats past the multiplier");
  endtask

  // Pass A: ct to FFT0, FFT0 to the multiplier, multiplier to FFT1 inverse, FFT1 to ct
  task automatic run_pass_a(int pct0, int pct1);
    int beats;
    mul_drive = 1;
    start_pass(PASS_A, pct0, pct1, 4'd9, 4'd8);
    repeat (60 * BEATS) begin
      @(posedge clk);
      if (pairs0.size() == BEATS) break;
    end
    repeat (10) @(posedge clk);

    beats = 0;
    for (int i = 0; i < BEATS && i < sent0.size() && i < pairs0.size(); i++) begin
      if (took0[i] == sent0[i] && mul_took[0][i] == took0[i] &&
          took1[i] == marked(mul_took[0][i], 0) && pairs0[i] == took1[i]) begin
        beats++;
      end
    end
    check(beats == BEATS, $sformatf("A: %0d of %0d beats went through the chain in order",
                                    beats, BEATS));
    check(fft0_cfg.log2_n == 4'd9 && !fft0_cfg.inverse && fft1_cfg.log2_n == 4'd9 &&
          fft1_cfg.inverse, "A: FFT configuration");
    check(out_beats == 0, "A: beats reached the output");
  endtask

  // The RD build ignores a CS pass
  task automatic run_absent(pass_t pass_type);
    mul_drive = 1;
    start_pass(pass_type, 100, 100, 4'd0, 4'd0);
    repeat (200) @(posedge clk);
    check(sent0.size() == 0 && took0.size() == 0 && took1.size() == 0 &&
          mul_took[0].size() == 0, $sformatf("%s: routed in the RD build", pass_type.name()));
  endtask

  // Pass C: ct to rcmc, rcmc to spmul, spmul back to ct
  task automatic run_pass_c(int pct_rcmc, int pct_spmul);
    bit rcmc_ok = 1'b1;
    bit spmul_ok = 1'b1;
    bit written_ok = 1'b1;
    start_pass(PASS_C, pct_rcmc, pct_spmul, 4'd0, 4'd0);
    repeat (40 * BEATS) begin
      @(posedge clk);
      if (c_written.size() == BEATS) break;
    end
    repeat (10) @(posedge clk);

    check(c_rcmc_took.size() == BEATS && c_spmul_took.size() == BEATS &&
          c_written.size() == BEATS, $sformatf(
          "PASS_C: rcmc took %0d, spmul took %0d, ct got %0d of %0d beats",
          c_rcmc_took.size(), c_spmul_took.size(), c_written.size(), BEATS));
    for (int beat = 0; beat < BEATS && beat < c_written.size(); beat++) begin
      if (beat >= c_spmul_took.size() || beat >= c_rcmc_took.size() || beat >= c_sent.size()) break;
      rcmc_ok = rcmc_ok && c_rcmc_took[beat] == c_sent[beat];
      spmul_ok = spmul_ok && c_spmul_took[beat] == rcmc_change(c_rcmc_took[beat]);
      written_ok = written_ok && c_written[beat] == spmul_change(c_spmul_took[beat]);
    end
    check(rcmc_ok, "PASS_C: rcmc input differs from the corner-turn stream");
    check(spmul_ok, "PASS_C: spmul input differs from the rcmc output");
    check(written_ok, "PASS_C: corner-turn write stream differs from the spmul output");
    check(took0.size() == 0 && took1.size() == 0 && stray == 0, $sformatf(
          "PASS_C: %0d cycles with a stream outside the chain active", stray));
  endtask

  initial begin
    pass_bus.ctl = '0;
    mul_drive = 0;
    if (BUILD == BUILD_RD) begin
      run_pass_c(60, 60);
      run_pass_c(95, 25);
      run_pass_c(25, 95);
      run_pass_a(60, 60);
      run_pass_a(95, 40);
    end
    run_pass(PASS_B, 60, 60);
    run_pass(PASS_B, 90, 30);
    run_pass(PASS_B, 30, 90);
    run_pass(PASS_D, 50, 80);
    if (BUILD == BUILD_CS) begin
      run_pass(PASS_S1, 60, 60);
      run_pass(PASS_S1, 90, 30);
      run_pass(PASS_S3, 30, 90);
      run_chain(PASS_T, 60, 60);
      run_chain(PASS_S2, 60, 60);
      run_chain(PASS_S2, 95, 40);
    end else begin
      run_reference(60);
      run_absent(PASS_S1);
      run_absent(PASS_S2);
      run_absent(PASS_T);
    end
    $display("route: %0d passed, %0d failed", checks - errors, errors + lane_errors);
    if (errors + lane_errors != 0) $fatal(1, "route failed");
    $finish;
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME ("route"),
      .LIMIT(64'd500_000)
  ) u_watchdog (
      .clk        (clk),
      .passed     (checks - errors),
      .failed     (errors + lane_errors),
      .case_failed(1'b0)
  );

endmodule
