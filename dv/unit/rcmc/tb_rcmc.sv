// Unit testbench of lip_rcmc against the C reference interpolation
`include "dv/unit/common/tb_watchdog.svh"

module tb_rcmc;
  import lip_pkg::*;

  import "DPI-C" function void rcmc_ref_put(
    input int position,
    input int unsigned re,
    input int unsigned im
  );
  import "DPI-C" function int rcmc_ref_run(
    input int cells,
    input int unsigned start_int,
    input longint unsigned start_frac,
    input longint unsigned slope
  );
  import "DPI-C" function int unsigned rcmc_ref_get(
    input int position,
    input int part
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic busy;

  lip_pass_if pass_bus ();
  lip_stream_if #(.LANES(2)) in_bus ();
  lip_stream_if #(.LANES(2)) out_bus ();
  lip_shift_if shift_bus ();
  lip_evt_if evt_bus ();

  lip_rcmc dut (
      .clk  (clk),
      .rst_n(rst_n),
      .pass (pass_bus),
      .busy (busy),
      .in   (in_bus),
      .out  (out_bus),
      .shift(shift_bus),
      .evt  (evt_bus)
  );

  always #1 clk = ~clk;

  // Pass under test
  int line_cells;
  int line_pairs;
  int groups;
  int lines;
  fp32_t data_re[];
  fp32_t data_im[];
  fp32_t expect_re[];
  fp32_t expect_im[];
  logic [31:0] start_int[];
  logic [63:0] start_frac[];
  logic [63:0] slope[];
  int saturated_lines;

  // Traffic shape. Bursty input stops for long stretches, so the output
  // catches up and issues with the input exactly the minimum distance ahead.
  bit in_bursty = 1'b0;
  int in_hold = 0;
  int in_valid_pct = 100;
  int shift_valid_pct = 100;
  int out_ready_pct = 100;
  bit checking = 1'b0;

  // Results
  int passed = 0;
  int failed = 0;
  int beats_in;
  int beats_out;
  int shift_words;
  int sat_pulses;
  int first_in_cycle;
  int last_in_cycle;
  int first_out_cycle;
  int last_out_cycle;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: %s", what);
    end
  endtask

  // Stimulus values
  function automatic fp32_t random_fp();
    int pick = $urandom_range(0, 999);
    if (pick < 10) return {1'($urandom), 31'h0};
    if (pick < 20) return {1'($urandom), 8'h00, 23'($urandom)};
    if (pick == 20) return {1'($urandom), 8'hFF, 23'h0};
    if (pick == 21) return FP_QNAN;
    return {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom)};
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // Start and slope of one line. Slopes stay below one cell per cell, as the
  // geometry engine gives them, and some lines run into saturation.
  task automatic random_shift(int line);
    int kind = $urandom_range(0, 9);
    start_frac[line] = random64();
    slope[line] = '0;
    case (kind)
      0, 1: start_int[line] = $urandom_range(0, 70);
      2, 3: begin
        start_int[line] = $urandom_range(0, 60);
        slope[line] = (64'd1 << 60) / 64'(line_cells) * 64'($urandom_range(0, 192));
      end
      4: begin
        start_int[line] = $urandom_range(0, 3);
        slope[line] = {2'b11, 62'($urandom_range(0, 32'hFFFF_FFFF))};
      end
      5: begin
        start_int[line]  = 64;
        start_frac[line] = '0;
      end
      6: begin
        start_int[line] = 32'h7FFF_0000 + $urandom_range(0, 16'hFFFF);
        slope[line] = random64() >> 1;
      end
      7: begin
        start_int[line] = 63;
        slope[line] = (64'd1 << 62) / 64'(line_cells);
      end
      8: start_int[line] = 63;
      default: begin
        start_int[line] = $urandom_range(0, 2);
        slope[line] = random64() >> $urandom_range(4, 12);
      end
    endcase
  endtask

  // Lines, shifts and expected output of one pass
  task automatic build_pass(int cells, int log2_np);
    line_cells = cells;
    line_pairs = cells / 2;
    lines = 1 << log2_np;
    groups = lines / 4;
    data_re = new[lines * cells];
    data_im = new[lines * cells];
    expect_re = new[lines * cells];
    expect_im = new[lines * cells];
    start_int = new[lines];
    start_frac = new[lines];
    slope = new[lines];
    saturated_lines = 0;
    for (int line = 0; line < lines; line++) begin
      random_shift(line);
      for (int r = 0; r < cells; r++) begin
        data_re[line*cells+r] = random_fp();
        data_im[line*cells+r] = random_fp();
        rcmc_ref_put(r, data_re[line*cells+r], data_im[line*cells+r]);
      end
      saturated_lines += rcmc_ref_run(cells, start_int[line], start_frac[line], slope[line]);
      for (int r = 0; r < cells; r++) begin
        expect_re[line*cells+r] = rcmc_ref_get(r, 0);
        expect_im[line*cells+r] = rcmc_ref_get(r, 1);
      end
    end
  endtask

  function automatic tag_t line_tag(int group, int bin);
    return {6'(group), 2'(bin)};
  endfunction

  // Input beats in pass C group order
  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      in_bus.valid <= 1'b0;
      if (!checking) beats_in <= 0;
    end else begin
      automatic int beat = beats_in;
      if (in_bus.valid && in_bus.ready) begin
        if (beat == 0) first_in_cycle <= cycle;
        last_in_cycle <= cycle;
        beat++;
      end
      beats_in <= beat;
      if (!in_bus.valid || in_bus.ready) begin
        automatic int total = groups * line_pairs * 4;
        automatic int bin = beat % 4;
        automatic int pair = (beat / 4) % line_pairs;
        automatic int group = beat / (4 * line_pairs);
        automatic int base = (group * 4 + bin) * line_cells + 2 * pair;
        automatic bit send = $urandom_range(0, 99) < in_valid_pct;
        if (in_bursty) begin
          // Positive counts a burst down, negative a pause
          if (in_hold == 0)
            in_hold <= $urandom_range(0, 1) ? $urandom_range(1, 40) : -$urandom_range(20, 300);
          else if (in_hold > 0) in_hold <= in_hold - 1;
          else in_hold <= in_hold + 1;
          send = in_hold > 0;
        end
        in_bus.valid <= beat < total && send;
        if (beat < total) begin
          in_bus.data[0] <= '{im: data_im[base], re: data_re[base]};
          in_bus.data[1] <= '{im: data_im[base+1], re: data_re[base+1]};
          in_bus.last <= pair == line_pairs - 1 && bin == 3;
          in_bus.eop <= pair == line_pairs - 1 && bin == 3 && group == groups - 1;
          in_bus.tag <= line_tag(group, bin);
        end
      end
    end
  end

  // Shift words, one per line in line order
  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      shift_bus.valid <= 1'b0;
      if (!checking) shift_words <= 0;
    end else begin
      automatic int line = shift_words;
      if (shift_bus.valid && shift_bus.ready) line++;
      shift_words <= line;
      if (!shift_bus.valid || shift_bus.ready) begin
        shift_bus.valid <= line < lines && $urandom_range(0, 99) < shift_valid_pct;
        if (line < lines) begin
          shift_bus.start <= {start_int[line], start_frac[line]};
          shift_bus.slope <= slope[line];
          shift_bus.tag   <= line_tag(line / 4, line % 4);
        end
      end
    end
  end

  // Output check
  always @(posedge clk) begin
    if (!rst_n) begin
      out_bus.ready <= 1'b0;
    end else begin
      out_bus.ready <= $urandom_range(0, 99) < out_ready_pct;
      if (!checking) begin
        beats_out  <= 0;
        sat_pulses <= 0;
      end else begin
        if (evt_bus.shift_sat) sat_pulses <= sat_pulses + 1;
        if (out_bus.valid && out_bus.ready) begin
          automatic int beat = beats_out;
          automatic int bin = beat % 4;
          automatic int pair = (beat / 4) % line_pairs;
          automatic int group = beat / (4 * line_pairs);
          automatic int base = (group * 4 + bin) * line_cells + 2 * pair;
          automatic bit last = pair == line_pairs - 1 && bin == 3;
          automatic bit ok = beat < groups * line_pairs * 4;
          if (ok) begin
            ok = out_bus.data[0].re == expect_re[base] && out_bus.data[0].im == expect_im[base] &&
                out_bus.data[1].re == expect_re[base+1] && out_bus.data[1].im == expect_im[base+1] &&
                out_bus.tag == line_tag(group, bin) && out_bus.last == last &&
                out_bus.eop == (last && group == groups - 1);
          end
          if (!ok && failed < 20) begin
            $display("ERROR: beat %0d (group %0d pair %0d bin %0d) got %h %h %h %h tag %h last %0b",
                     beat, group, pair, bin, out_bus.data[0].re, out_bus.data[0].im,
                     out_bus.data[1].re, out_bus.data[1].im, out_bus.tag, out_bus.last);
            if (beat < groups * line_pairs * 4) begin
              $display("       expected %h %h %h %h", expect_re[base], expect_im[base],
                       expect_re[base+1], expect_im[base+1]);
            end
          end
          if (ok) passed++;
          else failed++;
          if (beat == 0) first_out_cycle <= cycle;
          last_out_cycle <= cycle;
          beats_out <= beat + 1;
        end
      end
    end
  end

  // Pass control
  task automatic start_pass(int log2_nr, int chirp_len, int log2_np);
    pass_ctl_t ctl = '0;
    ctl.start = 1'b1;
    ctl.pass = PASS_C;
    ctl.prm.log2_nr = log2n_t'(log2_nr);
    ctl.prm.chirp_len = (LOG2_N_MAX + 1)'(chirp_len);
    ctl.prm.log2_np = log2n_t'(log2_np);
    pass_bus.ctl <= ctl;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
    checking <= 1'b1;
  endtask

  task automatic stop_pass();
    pass_bus.ctl.stop <= 1'b1;
    checking <= 1'b0;
    @(posedge clk);
    pass_bus.ctl.stop <= 1'b0;
  endtask

  task automatic wait_done(string name);
    int cycles = 0;
    int total = groups * line_pairs * 4;
    while ((busy || beats_out < total) && cycles < 2_000_000) begin
      @(posedge clk);
      cycles++;
    end
    check(!busy && beats_out == total, $sformatf(
          "%s: %0d of %0d beats out, busy %0b", name, beats_out, total, busy));
    check(sat_pulses == saturated_lines, $sformatf(
          "%s: %0d shift_sat pulses for %0d saturated lines", name, sat_pulses, saturated_lines));
    repeat (20) @(posedge clk);
    check(!out_bus.valid && !busy, $sformatf("%s: output after the pass", name));
    checking <= 1'b0;
    @(posedge clk);
  endtask

  // One full pass with N_v = 2^log2_nr - chirp_len cells per line
  task automatic run_pass(string name, int log2_nr, int chirp_len, int log2_np);
    build_pass((1 << log2_nr) - chirp_len, log2_np);
    start_pass(log2_nr, chirp_len, log2_np);
    wait_done(name);
    $display("%s: N_v %0d, %0d lines, %0d saturated, %0d cycles", name, line_cells, lines,
             saturated_lines, last_out_cycle - first_out_cycle + 1);
  endtask

  initial begin
    bit slow;
    slow = $test$plusargs("slow");
    pass_bus.ctl = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Rate on back-to-back groups, no gaps and no backpressure
    in_valid_pct = 100;
    shift_valid_pct = 100;
    out_ready_pct = 100;
    run_pass("rate", 8, 6, 8);
    begin
      int  total;
      int  span;
      real rate;
      total = groups * line_pairs * 4;
      span  = last_in_cycle - first_in_cycle + 1;
      rate  = 2.0 * total / span;
      $display("rate: %0d input samples in %0d cycles, %0.4f samples per cycle", 2 * total, span,
               rate);
      check(rate >= 1.999, $sformatf("rate: input %0.4f samples per cycle", rate));
      span = last_out_cycle - first_out_cycle + 1;
      rate = 2.0 * total / span;
      $display("rate: %0d output samples in %0d cycles, %0.4f samples per cycle", 2 * total, span,
               rate);
      check(rate >= 1.999, $sformatf("rate: output %0.4f samples per cycle", rate));
    end

    // Random gaps and backpressure
    in_valid_pct = 70;
    shift_valid_pct = 50;
    out_ready_pct = 60;
    run_pass("short", 8, 248, 8);
    run_pass("mid", 8, 6, 8);
    run_pass("long", 10, 8, 8);

    // Bursty input against a free output
    in_bursty = 1'b1;
    out_ready_pct = 100;
    run_pass("bursty", 8, 6, 8);
    in_bursty = 1'b0;

    // Stop in mid-pass, then a clean pass
    build_pass(250, 8);
    start_pass(8, 6, 8);
    repeat (3000) @(posedge clk);
    stop_pass();
    repeat (2) @(posedge clk);
    check(!busy, "stop: busy after stop");
    repeat (100) @(posedge clk);
    check(!out_bus.valid, "stop: output after stop");
    run_pass("after stop", 8, 6, 8);

    // Reset in mid-pass, and a pass started in the first cycle after it
    build_pass(250, 8);
    start_pass(8, 6, 8);
    repeat (2500) @(posedge clk);
    rst_n <= 1'b0;
    checking <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    build_pass(120, 8);
    start_pass(7, 8, 8);
    wait_done("after reset");
    $display("after reset: N_v %0d, %0d lines, %0d saturated", line_cells, lines, saturated_lines);

    if (slow) begin
      out_ready_pct = 90;
      in_valid_pct  = 95;
      repeat (4) run_pass("slow long", 10, 8, 8);
      out_ready_pct = 30;
      repeat (4) run_pass("slow short", 8, 240, 8);
    end

    $display("rcmc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rcmc: mismatches");
    $finish;
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME      ("rcmc"),
      .LIMIT     (64'd2_700_000),
      .SLOW_SCALE(64)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
