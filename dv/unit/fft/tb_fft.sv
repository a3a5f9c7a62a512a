// Unit testbench of lip_fft against the C reference model
`include "dv/unit/common/tb_watchdog.svh"

module tb_fft #(
    parameter int LOG2_N = 14
);

  import lip_pkg::*;

  import "DPI-C" function void fft_tb_put(
    input int index,
    input int unsigned re,
    input int unsigned im
  );
  import "DPI-C" function void fft_tb_run(
    input int log2n,
    input int inverse
  );
  import "DPI-C" function int unsigned fft_tb_expected(
    input int index,
    input int part
  );
  import "DPI-C" function real fft_tb_reference(
    input int index,
    input int part
  );
  import "DPI-C" function int unsigned fft_tb_to_word(input real value);
  import "DPI-C" function real fft_tb_to_real(input int unsigned word);

  localparam real SQNR_MIN_DB = 120.0;
  localparam int FLUSH_IDLE_MAX = 4;

  typedef struct {
    cplx_t data;
    logic  last;
    logic  eop;
    tag_t  tag;
  } beat_t;

  typedef cplx_t line_t[];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic busy;
  fft_cfg_t cfg = '{log2_n: 4'd8, inverse: 1'b0};
  longint cycle = 0;

  lip_stream_if #(.LANES(1)) in_if ();
  lip_stream_if #(.LANES(1)) out_if ();

  lip_fft #(
      .LOG2_N(LOG2_N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .flush(flush),
      .busy (busy),
      .in   (in_if),
      .out  (out_if)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Results
  int passed = 0;
  int failed = 0;
  int mismatches = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Input driver
  beat_t in_queue[$];
  int gap_percent = 0;
  longint first_in_cycle;
  longint last_in_cycle;
  int in_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_if.valid <= 1'b0;
    end else begin
      if (in_if.valid && in_if.ready) begin
        void'(in_queue.pop_front());
        if (in_count == 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
        in_count++;
      end
      if (!(in_if.valid && !in_if.ready)) begin
        if (in_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
          in_if.valid <= 1'b1;
          in_if.data[0] <= in_queue[0].data;
          in_if.last <= in_queue[0].last;
          in_if.eop <= in_queue[0].eop;
          in_if.tag <= in_queue[0].tag;
        end else begin
          in_if.valid <= 1'b0;
        end
      end
    end
  end

  // Output monitor
  beat_t expect_queue[$];
  cplx_t captured[$];
  int stall_percent = 0;
  bit ignore_output = 1'b0;
  longint first_out_cycle;
  longint last_out_cycle;
  int out_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_if.ready <= 1'b0;
    end else begin
      out_if.ready <= $urandom_range(99) >= stall_percent;
      if (out_if.valid && out_if.ready && !ignore_output) begin
        if (out_count == 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        out_count++;
        if (expect_queue.size() == 0) begin
          if (mismatches++ < 10)
            $display("FAIL: output beat with nothing expected at cycle %0d", cycle);
        end else begin
          beat_t want;
          want = expect_queue.pop_front();
          captured.push_back(out_if.data[0]);
          if (out_if.data[0] !== want.data || out_if.last !== want.last ||
              out_if.eop !== want.eop || out_if.tag !== want.tag) begin
            if (mismatches++ < 10) begin
              $display("FAIL: tag %0d got %h last %b eop %b tag %0d, want %h last %b eop %b",
                       want.tag, out_if.data[0], out_if.last, out_if.eop, out_if.tag, want.data,
                       want.last, want.eop);
            end
          end
        end
      end
    end
  end

  // Stimulus
  function automatic fp32_t to_fp(real value);
    return fft_tb_to_word(value);
  endfunction

  function automatic real to_real(fp32_t word);
    return fft_tb_to_real(word);
  endfunction

  function automatic line_t random_line(int n);
    line_t line = new[n];
    foreach (line[k]) begin
      line[k].re = to_fp((real'($urandom) / 4294967296.0) * 2.0 - 1.0);
      line[k].im = to_fp((real'($urandom) / 4294967296.0) * 2.0 - 1.0);
    end
    return line;
  endfunction

  function automatic line_t impulse_line(int n);
    line_t line = new[n];
    int where = $urandom_range(n - 1);
    foreach (line[k]) line[k] = '0;
    line[where].re = to_fp(0.75);
    line[where].im = to_fp(-0.5);
    return line;
  endfunction

  function automatic line_t tone_line(int n);
    line_t line = new[n];
    real   bin = real'($urandom_range(n - 1)) + 0.25;
    foreach (line[k]) begin
      real angle = 2.0 * 3.14159265358979323846 * bin * real'(k) / real'(n);
      line[k].re = to_fp($cos(angle));
      line[k].im = to_fp($sin(angle));
    end
    return line;
  endfunction

  // Expected output of every line from the model, and its float64 reference
  typedef real reference_t[];
  reference_t references[$];

  task automatic queue_line(line_t line, int log2n, bit inverse, tag_t tag, bit eop);
    int n = 1 << log2n;
    reference_t reference = new[2 * n];
    foreach (line[k]) fft_tb_put(k, line[k].re, line[k].im);
    fft_tb_run(log2n, int'(inverse));
    for (int k = 0; k < n; k++) begin
      beat_t beat;
      beat.data.re = fft_tb_expected(k, 0);
      beat.data.im = fft_tb_expected(k, 1);
      beat.last = k == n - 1;
      beat.eop = eop && (k == n - 1);
      beat.tag = tag;
      expect_queue.push_back(beat);
      reference[2*k] = fft_tb_reference(k, 0);
      reference[2*k+1] = fft_tb_reference(k, 1);
      beat.data = line[k];
      in_queue.push_back(beat);
    end
    references.push_back(reference);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while ((in_queue.size() != 0 || expect_queue.size() != 0 || busy) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("pass finished within %0d cycles", limit));
    repeat (2) @(posedge clk);
  endtask

  function automatic real sqnr_db(real signal, real noise);
    if (noise == 0.0) return 999.0;
    return 10.0 * $log10(signal / noise);
  endfunction

  // Runs one pass and returns the captured output words of every line
  task automatic run_pass(line_t lines[], int log2n, bit inverse, output line_t results[]);
    int n = 1 << log2n;
    wait_idle(8 * n + 100000);
    cfg = '{log2_n: log2n_t'(log2n), inverse: inverse};
    captured.delete();
    references.delete();
    mismatches = 0;
    foreach (lines[i])
      queue_line(lines[i], log2n, inverse, tag_t'($urandom), i == lines.size() - 1);
    wait_idle(40 * n * lines.size() + 200000);
    results = new[lines.size()];
    foreach (results[i]) begin
      results[i] = new[n];
      foreach (results[i][k]) results[i][k] = (captured.size() > i * n + k) ? captured[i*n+k] : '0;
    end
    check(mismatches == 0 && captured.size() == n * lines.size(), $sformatf(
          "%0d-point %s pass of %0d lines bit-exact (%0d mismatches, %0d of %0d beats)",
          n,
          inverse ? "inverse" : "forward",
          lines.size(),
          mismatches,
          captured.size(),
          n * lines.size()
          ));
  endtask

  // SQNR of one line of the last pass against its float64 reference
  function automatic real sqnr_f64(line_t got, reference_t reference);
    real signal = 0.0;
    real noise = 0.0;
    foreach (got[k]) begin
      real re = reference[2*k];
      real im = reference[2*k+1];
      signal += re * re + im * im;
      noise += (to_real(got[k].re) - re) ** 2 + (to_real(got[k].im) - im) ** 2;
    end
    return sqnr_db(signal, noise);
  endfunction

  function automatic real sqnr_words(line_t got, line_t want);
    real signal = 0.0;
    real noise = 0.0;
    foreach (got[k]) begin
      real re = to_real(want[k].re);
      real im = to_real(want[k].im);
      signal += re * re + im * im;
      noise += (to_real(got[k].re) - re) ** 2 + (to_real(got[k].im) - im) ** 2;
    end
    return sqnr_db(signal, noise);
  endfunction

  // Sizes, directions and signals with gaps and backpressure
  task automatic test_sizes(int log2n);
    int n = 1 << log2n;
    line_t forward_in[] = new[3];
    line_t forward_out[];
    line_t inverse_in[] = new[3];
    line_t inverse_out[];
    real forward_db;
    real round_trip_db;

    gap_percent   = 20;
    stall_percent = 20;
    forward_in[0] = random_line(n);
    forward_in[1] = impulse_line(n);
    forward_in[2] = tone_line(n);
    run_pass(forward_in, log2n, 1'b0, forward_out);
    forward_db = sqnr_f64(forward_out[0], references[0]);

    gap_percent = 20;
    stall_percent = 20;
    inverse_in[0] = forward_out[0];
    inverse_in[1] = impulse_line(n);
    inverse_in[2] = tone_line(n);
    run_pass(inverse_in, log2n, 1'b1, inverse_out);
    round_trip_db = sqnr_words(inverse_out[0], forward_in[0]);

    $display("%6d points: forward SQNR %.1f dB against float64, round trip %.1f dB", n, forward_db,
             round_trip_db);
    check(forward_db >= SQNR_MIN_DB, $sformatf("%0d-point forward SQNR %.1f dB", n, forward_db));
    check(round_trip_db >= SQNR_MIN_DB, $sformatf(
          "%0d-point round trip SQNR %.1f dB", n, round_trip_db));
  endtask

  // One sample per cycle over back-to-back lines
  task automatic test_throughput(int log2n, int line_count);
    int n = 1 << log2n;
    line_t lines[] = new[line_count];
    line_t results[];
    longint in_span;
    longint out_span;

    foreach (lines[i]) lines[i] = random_line(n);
    gap_percent   = 0;
    stall_percent = 0;
    wait_idle(100000);
    in_count  = 0;
    out_count = 0;
    run_pass(lines, log2n, 1'b0, results);
    in_span  = last_in_cycle - first_in_cycle + 1;
    out_span = last_out_cycle - first_out_cycle + 1;
    $display(
        "%6d points, %0d lines: %0d cycles first input to last output, input %0d and output %0d cycles for %0d samples",
        n, line_count, last_out_cycle - first_in_cycle + 1, in_span, out_span, n * line_count);
    check(in_count == n * line_count && in_span == longint'(n * line_count), $sformatf(
          "%0d-point input at one sample per cycle", n));
    check(out_count == n * line_count && out_span == longint'(n * line_count), $sformatf(
          "%0d-point output at one sample per cycle", n));
  endtask

  // Flush in mid-line or mid-output, then a clean line
  task automatic test_flush(int log2n, int inputs_before, int outputs_before);
    int n = 1 << log2n;
    line_t lines[] = new[2];
    line_t clean[] = new[1];
    line_t results[];
    int idle_wait = 0;
    int late_beats;

    gap_percent   = 10;
    stall_percent = 30;
    wait_idle(100000);
    cfg = '{log2_n: log2n_t'(log2n), inverse: 1'b0};
    lines[0] = random_line(n);
    lines[1] = random_line(n);
    in_count = 0;
    out_count = 0;
    foreach (lines[i]) queue_line(lines[i], log2n, 1'b0, tag_t'(i), i == 1);
    while ((in_count < inputs_before || out_count < outputs_before) &&
           (in_queue.size() != 0 || busy)) begin
      @(posedge clk);
    end
    check(busy, "flush point reached in the pass");

    // Abandon everything in flight
    ignore_output = 1'b1;
    in_queue.delete();
    expect_queue.delete();
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    while (busy && idle_wait < 100) begin
      @(posedge clk);
      idle_wait++;
    end
    check(idle_wait <= FLUSH_IDLE_MAX, $sformatf("idle %0d cycles after flush", idle_wait));
    ignore_output = 1'b0;
    late_beats = 0;
    repeat (50) begin
      @(posedge clk);
      if (out_if.valid) late_beats++;
    end
    check(late_beats == 0, "no output after flush");

    clean[0] = random_line(2048);
    gap_percent = 10;
    stall_percent = 10;
    run_pass(clean, 11, 1'b0, results);
  endtask

  // Reset in mid-line, then a clean line
  task automatic test_reset(int log2n);
    int n = 1 << log2n;
    line_t lines[] = new[1];
    line_t clean[] = new[1];
    line_t results[];

    gap_percent   = 10;
    stall_percent = 10;
    wait_idle(100000);
    cfg = '{log2_n: log2n_t'(log2n), inverse: 1'b1};
    in_count = 0;
    lines[0] = random_line(n);
    queue_line(lines[0], log2n, 1'b1, 8'd7, 1'b1);
    while (in_count < n / 2) @(posedge clk);

    ignore_output = 1'b1;
    in_queue.delete();
    expect_queue.delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ignore_output = 1'b0;
    check(!busy && !out_if.valid, "idle after reset in mid-line");

    clean[0] = random_line(1024);
    run_pass(clean, 10, 1'b0, results);
  endtask

  // Infinities and NaNs through the inverse scaling, which must pass them
  // unchanged. The first line overflows in the butterflies, the second
  // carries an infinity and a NaN from its input.
  task automatic test_non_finite(int log2n);
    int n = 1 << log2n;
    line_t lines[] = new[3];
    line_t results[];
    int expected_non_finite = 0;

    lines[0] = new[n];
    foreach (lines[0][k]) begin
      lines[0][k].re = 32'h7F40_0000;
      lines[0][k].im = 32'hFF40_0000;
    end
    lines[1] = impulse_line(n);
    lines[1][n/3].re = 32'hFF80_0000;
    lines[1][n/5].im = 32'h7FC0_0000;
    lines[2] = random_line(n);

    for (int i = 0; i < 2; i++) begin
      foreach (lines[i][k]) fft_tb_put(k, lines[i][k].re, lines[i][k].im);
      fft_tb_run(log2n, 1);
      for (int k = 0; k < 2 * n; k++) begin
        fp32_t word = fft_tb_expected(k / 2, k % 2);
        if (word[30:23] == 8'hFF) expected_non_finite++;
      end
    end

    gap_percent   = 10;
    stall_percent = 10;
    run_pass(lines, log2n, 1'b1, results);
    check(expected_non_finite > 0, $sformatf(
          "%0d-point inverse pass with non-finite samples: %0d non-finite output words", n,
          expected_non_finite));
  endtask

  initial begin
    int slow;
    line_t one[] = new[1];
    line_t results[];

    if (!$value$plusargs("slow=%d", slow)) slow = 0;
    in_if.valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Sizes 256 to 16,384, both directions
    for (int log2n = LOG2_N_MIN; log2n <= LOG2_N; log2n++) test_sizes(log2n);

    // Throughput
    test_throughput(LOG2_N, 3);
    test_throughput(11, 8);

    // Size changes between passes
    gap_percent = 10;
    stall_percent = 10;
    one[0] = random_line(1024);
    run_pass(one, 10, 1'b0, results);
    one[0] = random_line(1 << LOG2_N);
    run_pass(one, LOG2_N, 1'b0, results);
    one[0] = random_line(1024);
    run_pass(one, 10, 1'b1, results);

    // Flush in mid-line and in mid-output
    test_flush(LOG2_N - 2, (1 << (LOG2_N - 2)) * 4 / 3, 0);
    test_flush(8, 0, 300);

    // Reset under traffic
    test_reset(12);

    // Non-finite samples in an inverse pass
    test_non_finite(10);

    // Longer random runs
    if (slow != 0) begin
      for (int round = 0; round < 4; round++) begin
        for (int log2n = LOG2_N_MIN; log2n <= LOG2_N; log2n++) test_sizes(log2n);
      end
    end

    $display("lip_fft: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lip_fft unit test failed");
    $finish;
  end

  initial begin
    #10000000;
    $display("lip_fft: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "lip_fft unit test timed out");
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME      ("lip_fft"),
      .LIMIT     (64'd3_000_000),
      .SLOW_SCALE(64)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
