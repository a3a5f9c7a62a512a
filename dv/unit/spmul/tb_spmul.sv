// Unit testbench of lip_spmul against the model's binary32 operators
`include "dv/unit/common/tb_watchdog.svh"

module tb_spmul #(
    parameter int BUILD = 0
);
  import lip_pkg::*;

  localparam int LOG2_N = 12;
  localparam int N = 1 << LOG2_N;

  import "DPI-C" function int unsigned common_fp_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function void common_cmul(
    input  int unsigned x_re,
    input  int unsigned x_im,
    input  int unsigned w_re,
    input  int unsigned w_im,
    output int unsigned y_re,
    output int unsigned y_im
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic busy;

  lip_pass_if pass_bus ();
  lip_stream_if #(.LANES(2)) in_bus ();
  lip_stream_if #(.LANES(2)) out_bus ();
  lip_phasor_if phasor_bus ();
  lip_stream_if #(.LANES(1)) in2_bus ();
  lip_stream_if #(.LANES(1)) out2_bus ();
  lip_stream_if #(.LANES(1)) in3_bus ();
  lip_stream_if #(.LANES(1)) out3_bus ();
  lip_phasor_if phasor1_bus ();
  lip_phasor_if phasor2_bus ();
  lip_phasor_if phasor3_bus ();

  lip_spmul #(
      .LOG2_N(LOG2_N),
      .BUILD (BUILD)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .pass   (pass_bus),
      .busy   (busy),
      .in     (in_bus),
      .out    (out_bus),
      .phasor (phasor_bus),
      .in2    (in2_bus),
      .out2   (out2_bus),
      .in3    (in3_bus),
      .out3   (out3_bus),
      .phasor1(phasor1_bus),
      .phasor2(phasor2_bus),
      .phasor3(phasor3_bus)
  );

  always #1 clk = ~clk;

  // Expected output beats, in order
  typedef struct {
    cplx_t [1:0] data;
    logic two_lanes;
    logic last;
    logic eop;
    tag_t tag;
  } expect_t;

  expect_t expected[$];
  cplx_t store_model[N];
  int passed = 0;
  int failed = 0;
  int out_ready_pct = 70;
  int in_valid_pct = 80;
  bit drop_output = 1'b0;

  function automatic fp32_t random_fp();
    int pick = $urandom_range(0, 99);
    logic [7:0] exponent = 8'($urandom_range(100, 150));
    if (pick < 2) return {1'($urandom), 31'h0};
    if (pick < 4) return {1'($urandom), 8'h00, 23'($urandom)};
    if (pick == 4) return {1'($urandom), 8'hFF, 23'h0};
    if (pick == 5) return FP_QNAN;
    return {1'($urandom), exponent, 23'($urandom)};
  endfunction

  function automatic cplx_t random_cplx();
    cplx_t value;
    value.re = random_fp();
    value.im = random_fp();
    return value;
  endfunction

  function automatic cplx_t model_cmul(cplx_t x, cplx_t w);
    int unsigned y_re;
    int unsigned y_im;
    cplx_t y;
    common_cmul(x.re, x.im, w.re, w.im, y_re, y_im);
    y.re = y_re;
    y.im = y_im;
    return y;
  endfunction

  // Pass control
  task automatic start_pass(pass_t pass_type);
    pass_ctl_t ctl = '0;
    ctl.start = 1'b1;
    ctl.pass  = pass_type;
    @(posedge clk);
    pass_bus.ctl <= ctl;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
  endtask

  task automatic stop_pass();
    @(posedge clk);
    pass_bus.ctl.stop <= 1'b1;
    @(posedge clk);
    pass_bus.ctl.stop <= 1'b0;
  endtask

  task automatic wait_idle();
    int cycles = 0;
    wait_sent();
    @(posedge clk);
    while (busy && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    if (busy) begin
      $display("ERROR: ", "spmul still busy after %0d cycles", cycles);
      failed++;
    end
  endtask

  // Stream drivers, one beat a cycle at most from their queues
  typedef struct {
    cplx_t [1:0] data;
    index_t win_idx;
    logic last;
    logic eop;
    tag_t tag;
  } drive_t;

  drive_t data_queue  [$];
  drive_t phasor_queue[$];

  // Upstream units drop their beats on a stop as well
  bit source_flush = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || source_flush) begin
      in_bus.valid <= 1'b0;
      phasor_bus.valid <= 1'b0;
    end else begin
      if (in_bus.valid && in_bus.ready) void'(data_queue.pop_front());
      if (phasor_bus.valid && phasor_bus.ready) void'(phasor_queue.pop_front());
      if (!in_bus.valid || in_bus.ready) begin
        automatic int remaining = data_queue.size();
        in_bus.valid <= remaining > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (remaining > 0) begin
          automatic drive_t beat = data_queue[0];
          in_bus.data <= beat.data;
          in_bus.last <= beat.last;
          in_bus.eop  <= beat.eop;
          in_bus.tag  <= beat.tag;
        end
      end
      if (!phasor_bus.valid || phasor_bus.ready) begin
        automatic int remaining = phasor_queue.size();
        phasor_bus.valid <= remaining > 0 && $urandom_range(0, 99) < in_valid_pct;
        if (remaining > 0) begin
          automatic drive_t beat = phasor_queue[0];
          phasor_bus.phasor <= beat.data;
          phasor_bus.win_idx[0] <= beat.win_idx;
          phasor_bus.win_idx[1] <= beat.win_idx;
          phasor_bus.last <= beat.last;
          phasor_bus.tag <= beat.tag;
        end
      end
    end
  end

  task automatic send_beat(cplx_t lane0, cplx_t lane1, logic last, logic eop, tag_t tag);
    drive_t beat;
    beat.data[0] = lane0;
    beat.data[1] = lane1;
    beat.win_idx = '0;
    beat.last = last;
    beat.eop = eop;
    beat.tag = tag;
    data_queue.push_back(beat);
  endtask

  task automatic send_phasor(cplx_t p0, cplx_t p1, index_t win_idx, logic last, tag_t tag);
    drive_t beat;
    beat.data[0] = p0;
    beat.data[1] = p1;
    beat.win_idx = win_idx;
    beat.last = last;
    beat.eop = 1'b0;
    beat.tag = tag;
    phasor_queue.push_back(beat);
  endtask

  task automatic wait_sent();
    while (data_queue.size() != 0 || phasor_queue.size() != 0) @(posedge clk);
  endtask

  // Output monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      out_bus.ready <= 1'b0;
    end else begin
      out_bus.ready <= $urandom_range(0, 99) < out_ready_pct;
      if (out_bus.valid && out_bus.ready && !drop_output) check_beat();
    end
  end

  task automatic check_beat();
    expect_t want;
    bit ok;
    if (expected.size() == 0) begin
      $display("ERROR: ", "unexpected output beat");
      failed++;
      return;
    end
    want = expected.pop_front();
    ok = out_bus.data[0] == want.data[0] && out_bus.last == want.last &&
        out_bus.eop == want.eop && out_bus.tag == want.tag;
    if (want.two_lanes) ok = ok && out_bus.data[1] == want.data[1];
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10)
        $display(
            "ERROR: ",
            "got %h %h last %b eop %b tag %h, expected %h %h last %b eop %b tag %h",
            out_bus.data[0],
            out_bus.data[1],
            out_bus.last,
            out_bus.eop,
            out_bus.tag,
            want.data[0],
            want.data[1],
            want.last,
            want.eop,
            want.tag
        );
    end
  endtask

  // Pass R: the store takes the conjugate of one line
  task automatic run_pass_r(int length);
    start_pass(PASS_R);
    for (int k = 0; k < length; k++) begin
      cplx_t value = random_cplx();
      store_model[k] = value;
      store_model[k].im[31] = ~value.im[31];
      send_beat(value, random_cplx(), k == length - 1, k == length - 1, 8'h0);
    end
    wait_idle();
  endtask

  // Pass W: window values into the store
  task automatic run_pass_w(int length);
    start_pass(PASS_W);
    for (int k = 0; k < length; k++) begin
      cplx_t value;
      value.re = random_fp();
      value.im = FP_ZERO;
      store_model[k] = value;
      send_beat(value, random_cplx(), k == length - 1, k == length - 1, 8'h0);
    end
    wait_idle();
  endtask

  // Pass A: lines times the store
  task automatic run_pass_a(int length, int lines);
    start_pass(PASS_A);
    for (int line = 0; line < lines; line++) begin
      for (int k = 0; k < length; k++) begin
        expect_t want;
        cplx_t value = random_cplx();
        logic last = k == length - 1;
        logic eop = last && line == lines - 1;
        want.data[0] = model_cmul(value, store_model[k]);
        want.data[1] = '0;
        want.two_lanes = 1'b0;
        want.last = last;
        want.eop = eop;
        want.tag = tag_t'(line);
        expected.push_back(want);
        send_beat(value, random_cplx(), last, eop, tag_t'(line));
      end
    end
    wait_idle();
  endtask

  // Pass C: two lanes times window-scaled phasors
  task automatic run_pass_c(int pairs, int groups, int window_length);
    cplx_t data_beats[$][2];
    cplx_t phasor_beats[$][2];
    index_t indices[$];
    logic lasts[$];
    logic eops[$];
    tag_t tags[$];
    start_pass(PASS_C);
    for (int group = 0; group < groups; group++) begin
      index_t bin_index[4];
      for (int bin = 0; bin < 4; bin++)
      bin_index[bin] = index_t'($urandom_range(0, window_length - 1));
      for (int pair = 0; pair < pairs; pair++) begin
        for (int bin = 0; bin < 4; bin++) begin
          expect_t want;
          cplx_t x[2];
          cplx_t p[2];
          logic last = pair == pairs - 1 && bin == 3;
          for (int lane = 0; lane < 2; lane++) begin
            cplx_t q;
            x[lane] = random_cplx();
            p[lane] = random_cplx();
            q.re = common_fp_mul(store_model[bin_index[bin]].re, p[lane].re);
            q.im = common_fp_mul(store_model[bin_index[bin]].re, p[lane].im);
            want.data[lane] = model_cmul(x[lane], q);
          end
          want.two_lanes = 1'b1;
          want.last = last;
          want.eop = last && group == groups - 1;
          want.tag = {6'(group), 2'(bin)};
          expected.push_back(want);
          data_beats.push_back(x);
          phasor_beats.push_back(p);
          indices.push_back(bin_index[bin]);
          lasts.push_back(last);
          eops.push_back(want.eop);
          tags.push_back(want.tag);
        end
      end
    end
    foreach (data_beats[beat]) begin
      send_beat(data_beats[beat][0], data_beats[beat][1], lasts[beat], eops[beat], tags[beat]);
      send_phasor(phasor_beats[beat][0], phasor_beats[beat][1], indices[beat], lasts[beat],
                  tags[beat]);
    end
    wait_idle();
  endtask

  // Stop in the middle of pass A, then drop what was expected
  task automatic run_stop_mid_pass(int length);
    drop_output = 1'b1;
    start_pass(PASS_A);
    for (int k = 0; k < length / 2; k++) begin
      send_beat(random_cplx(), random_cplx(), 1'b0, 1'b0, 8'h0);
    end
    wait_sent();
    stop_pass();
    repeat (4) @(posedge clk);
    if (busy || out_bus.valid) begin
      $display("ERROR: ", "busy or output valid after stop");
      failed++;
    end
    drop_output = 1'b0;
  endtask

  // Stop with the pipeline and the output FIFO full, so that a count left
  // over from the stopped pass would block every later one
  task automatic run_stop_full(int length);
    int saved_ready = out_ready_pct;
    drop_output = 1'b1;
    out_ready_pct = 0;
    start_pass(PASS_A);
    for (int k = 0; k < length; k++) begin
      send_beat(random_cplx(), random_cplx(), 1'b0, 1'b0, 8'h0);
    end
    repeat (3 * length) @(posedge clk);
    if (in_bus.ready) begin
      $display("ERROR: ", "input still ready with the output held for %0d cycles", 3 * length);
      failed++;
    end
    source_flush = 1'b1;
    stop_pass();
    data_queue.delete();
    repeat (4) @(posedge clk);
    source_flush = 1'b0;
    if (busy || out_bus.valid) begin
      $display("ERROR: ", "busy or output valid after stop");
      failed++;
    end
    out_ready_pct = saved_ready;
    drop_output = 1'b0;
  endtask

  task automatic check_drained();
    repeat (50) @(posedge clk);
    if (expected.size() != 0) begin
      $display("ERROR: ", "%0d expected beats never came out", expected.size());
      failed += expected.size();
      expected.delete();
    end
  endtask

`include "tb_spmul_cs.svh"

  initial begin
    pass_bus.ctl = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (BUILD == BUILD_CS) begin
      run_cs();
      $display("spmul: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "spmul test failed");
      $finish;
    end

    run_pass_r(N);
    run_pass_a(N, 2);
    check_drained();

    out_ready_pct = 100;
    in_valid_pct  = 100;
    run_pass_a(256, 3);
    check_drained();

    out_ready_pct = 40;
    in_valid_pct  = 90;
    run_pass_w(1024);
    run_pass_c(16, 5, 1024);
    check_drained();

    run_stop_mid_pass(512);
    run_pass_r(512);
    run_pass_a(512, 2);
    check_drained();

    run_stop_full(256);
    run_pass_r(512);
    run_pass_a(512, 2);
    check_drained();

    out_ready_pct = 100;
    in_valid_pct  = 100;
    run_pass_w(N);
    run_pass_c(64, 4, N);
    check_drained();

    if (idle_violations != 0) begin
      $display("ERROR: ", "CS ports active in the RD build in %0d cycles", idle_violations);
      failed++;
    end else begin
      passed++;
    end

    $display("spmul: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "spmul test failed");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "spmul: timeout");
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME ("spmul"),
      .LIMIT((BUILD == BUILD_CS) ? 64'd100_000 : 64'd130_000)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
