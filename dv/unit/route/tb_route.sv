// lip_route in passes B and D with the two FFT inputs ready independently,
// and in pass C through stand-ins for lip_rcmc and lip_spmul
module tb_route;
  import lip_pkg::*;

  localparam int BEATS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int checks = 0;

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
  lip_stream_if #(.LANES(1)) phgen_table ();
  lip_stream_if #(.LANES(1)) phgen_chirp ();
  lip_stream_if #(.LANES(2)) rcmc_in ();
  lip_stream_if #(.LANES(2)) rcmc_out ();
  lip_stream_if #(.LANES(2)) out_in ();
  fft_cfg_t fft0_cfg;
  fft_cfg_t fft1_cfg;

  lip_route u_dut (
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

  assign phgen_chirp.valid = 1'b0;
  assign phgen_chirp.data = '0;
  assign phgen_chirp.last = 1'b0;
  assign phgen_chirp.eop = 1'b0;
  assign phgen_chirp.tag = '0;
  assign phgen_table.ready = 1'b0;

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

  always_ff @(posedge clk) begin
    rcmc_in.ready  <= rst_n && $urandom_range(99) < ready_pct0;
    spmul_in.ready <= rst_n && $urandom_range(99) < ready_pct1;
    if (rst_n && rcmc_in.valid && rcmc_in.ready) begin
      c_rcmc_took.push_back('{rcmc_in.data, rcmc_in.last, rcmc_in.eop, rcmc_in.tag});
    end
    if (rst_n && spmul_in.valid && spmul_in.ready) begin
      c_spmul_took.push_back('{spmul_in.data, spmul_in.last, spmul_in.eop, spmul_in.tag});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcmc_out.valid <= 1'b0;
      spmul_out.valid <= 1'b0;
      c_rcmc_back <= 0;
      c_spmul_back <= 0;
    end else begin
      automatic int rcmc_back = c_rcmc_back;
      automatic int spmul_back = c_spmul_back;
      if (rcmc_out.valid && rcmc_out.ready) rcmc_out.valid <= 1'b0;
      if (spmul_out.valid && spmul_out.ready) spmul_out.valid <= 1'b0;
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
      end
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

  task automatic run_pass(pass_t pass_type, int pct0, int pct1);
    sent0.delete();
    sent1.delete();
    took0.delete();
    took1.delete();
    back0.delete();
    back1.delete();
    pairs0.delete();
    pairs1.delete();
    ready_pct0 = pct0;
    ready_pct1 = pct1;
    rst_n = 1'b0;
    pass_bus.ctl = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    pass_bus.ctl.pass <= pass_type;
    pass_bus.ctl.prm.log2_np <= 4'd8;
    pass_bus.ctl.start <= 1'b1;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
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
    check(fft0_cfg.log2_n == 4'd8 && fft0_cfg.inverse == (pass_type == PASS_D), $sformatf(
          "%s: FFT configuration", pass_type.name()));
  endtask

  // Pass C: ct to rcmc, rcmc to spmul, spmul back to ct
  task automatic run_pass_c(int pct_rcmc, int pct_spmul);
    bit rcmc_ok = 1'b1;
    bit spmul_ok = 1'b1;
    bit written_ok = 1'b1;
    c_sent.delete();
    c_rcmc_took.delete();
    c_spmul_took.delete();
    c_written.delete();
    took0.delete();
    took1.delete();
    back0.delete();
    back1.delete();
    ready_pct0 = pct_rcmc;
    ready_pct1 = pct_spmul;
    rst_n = 1'b0;
    pass_bus.ctl = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    pass_bus.ctl.pass <= PASS_C;
    pass_bus.ctl.start <= 1'b1;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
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
    run_pass_c(60, 60);
    run_pass_c(95, 25);
    run_pass_c(25, 95);
    run_pass(PASS_B, 60, 60);
    run_pass(PASS_B, 90, 30);
    run_pass(PASS_B, 30, 90);
    run_pass(PASS_D, 50, 80);
    $display("route: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "route failed");
    $finish;
  end

endmodule
