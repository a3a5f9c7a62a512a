// Unit testbench of lip_out: output passes of every format with random
// stalls, checked byte by byte against the image computed here from the
// trim, layout and power rules, with the arithmetic from out_ref.c
`include "dv/unit/common/tb_watchdog.svh"

module tb_out;
  import lip_pkg::*;

  import "DPI-C" function int unsigned out_ref_add(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int unsigned out_ref_mul(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int unsigned out_ref_u16(
    int unsigned v,
    output int saturated
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic busy;
  int   passed;
  int   failed;
  int   random_passes = 8;

  always #1.5 clk = !clk;

  lip_pass_if pass_bus ();
  lip_stream_if #(.LANES(2)) stream ();
  lip_wr_if wr ();
  lip_evt_if evt ();

  lip_out #(
      .LOG2_N(12)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(busy),
      .in(stream),
      .wr(wr),
      .evt(evt)
  );

  tb_axi_wr_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .wr(wr)
  );

  // Pass being run
  typedef struct {
    int log2_np;
    int pairs;
    int aperture;
    int az_start;
    addr_t out_base;
    int out_stride;
  } pass_cfg_t;

  // Format of the pass, SLC unless set
  typedef enum {
    DATA_RANDOM,
    DATA_SMALL
  } data_kind_t;

  typedef struct {
    out_fmt_t fmt;
    int looks_rg;
    int looks_az;
    fp32_t scale;
    data_kind_t data;
  } format_cfg_t;

  pass_cfg_t cfg;
  format_cfg_t fmt = '{FMT_SLC, 1, 1, FP_ONE, DATA_RANDOM};
  cplx_t lines[int][$];
  int stall_pct = 20;
  int stop_after = -1;
  int nonfinite_expected;
  int nonfinite_seen;
  int sat_seen;
  int error_responses;
  bit sat_expected;
  longint beats_sent;

  always @(posedge clk) begin
    if (rst_n) begin
      nonfinite_seen <= nonfinite_seen + int'(evt.nonfinite);
      sat_seen <= sat_seen + int'(evt.out_sat);
      if (wr.b_valid && wr.b_resp != RESP_OKAY) error_responses <= error_responses + 1;
    end
  end

  // Image shape
  function automatic int element_bytes();
    case (fmt.fmt)
      FMT_POWER_FP32: return 4;
      FMT_POWER_U16: return 2;
      default: return 8;
    endcase
  endfunction

  function automatic int image_rows();
    return (2 * cfg.pairs) / fmt.looks_rg;
  endfunction

  function automatic int row_pixels();
    return ((1 << cfg.log2_np) - cfg.aperture) / fmt.looks_az;
  endfunction

  // Smallest legal stride plus a few blocks
  function automatic int random_stride();
    return 64 * ((row_pixels() * element_bytes() + 63) / 64 + $urandom_range(2));
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR %0t %s", $time, what);
    end
  endtask

  function automatic fp32_t random_word();
    fp32_t word = $urandom();
    if ($urandom_range(63) == 0) word[30:23] = '1;
    return word;
  endfunction

  // binary32 of a small integer
  function automatic fp32_t integer_word(int value);
    int magnitude = (value < 0) ? -value : value;
    int top = 0;
    if (magnitude == 0) return (value < 0) ? 32'h8000_0000 : '0;
    while ((magnitude >> (top + 1)) != 0) top++;
    return {value < 0, 8'(127 + top), 23'((magnitude << (23 - top)) & 32'h007F_FFFF)};
  endfunction

  // Power scenes: moderate values, with zeros, values whose square flushes,
  // huge values whose square overflows, infinities and NaNs now and then
  function automatic fp32_t power_word();
    fp32_t word = $urandom();
    int pick = $urandom_range(199);
    if (fmt.data == DATA_SMALL) return integer_word($urandom_range(16) - 8);
    if (pick == 0) word[30:23] = '1;
    else if (pick < 3) word[30:23] = 8'($urandom_range(70, 1));
    else if (pick < 5) word[30:0] = '0;
    else if (pick < 6) word[30:23] = 8'($urandom_range(250, 190));
    else word[30:23] = 8'($urandom_range(140, 112));
    return word;
  endfunction

  // Line content and the count of non-finite samples in the kept part
  function automatic void make_lines();
    int n_p = 1 << cfg.log2_np;
    lines.delete();
    nonfinite_expected = 0;
    for (int r = 0; r < 2 * cfg.pairs; r++) begin
      for (int k = 0; k < n_p; k++) begin
        cplx_t value;
        value.re = (fmt.fmt == FMT_SLC) ? random_word() : power_word();
        value.im = (fmt.fmt == FMT_SLC) ? random_word() : power_word();
        lines[r].push_back(value);
        if (((k - cfg.az_start + n_p) % n_p) < n_p - cfg.aperture
            && (value.re[30:23] == '1 || value.im[30:23] == '1)) begin
          nonfinite_expected++;
        end
      end
    end
  endfunction

  // Stream source, driven at the falling edge
  initial begin
    stream.valid = 1'b0;
    stream.data  = '0;
    stream.last  = 1'b0;
    stream.eop   = 1'b0;
    stream.tag   = '0;
  end

  event send_go;
  bit   send_done;

  initial begin
    forever begin
      @(send_go);
      beats_sent = 0;
      for (int cp = 0; cp < cfg.pairs && stop_after != 0; cp++) begin
        for (int k = 0; k < (1 << cfg.log2_np) && stop_after != 0; k++) begin
          bit taken;
          if (stall_pct > 0 && $urandom_range(99) < stall_pct) begin
            @(negedge clk);
            stream.valid = 1'b0;
            repeat ($urandom_range(3)) @(negedge clk);
          end
          @(negedge clk);
          stream.valid = 1'b1;
          stream.data[0] = lines[2*cp][k];
          stream.data[1] = lines[2*cp+1][k];
          stream.last = k == (1 << cfg.log2_np) - 1;
          stream.eop = stream.last && cp == cfg.pairs - 1;
          stream.tag = tag_t'(cp);
          forever begin
            taken = stream.ready && rst_n;
            @(posedge clk);
            if (taken || stop_after == 0) break;
            @(negedge clk);
          end
          if (taken) beats_sent++;
          if (stop_after > 0) stop_after--;
        end
      end
      @(negedge clk);
      stream.valid = 1'b0;
      send_done = 1;
    end
  end

  // With end_reset set, reset ends at the same edge, so the start falls in the
  // first cycle after reset
  task automatic start_pass(input pass_t pass_type, input bit end_reset = 1'b0);
    job_prm_t prm;
    prm = '0;
    prm.log2_np = log2n_t'(cfg.log2_np);
    prm.aperture = 15'(cfg.aperture);
    prm.az_start = index_t'(cfg.az_start);
    prm.out_base = cfg.out_base;
    prm.out_stride = cfg.out_stride;
    prm.out_fmt = fmt.fmt;
    prm.looks_rg_m1 = 3'(fmt.looks_rg - 1);
    prm.looks_az_m1 = 3'(fmt.looks_az - 1);
    prm.out_scale = fmt.scale;
    prm.log2_nr = 4'd8;
    prm.chirp_len = 15'(256 - 2 * cfg.pairs);
    @(posedge clk);
    if (end_reset) rst_n <= 1'b1;
    pass_bus.ctl.prm   <= prm;
    pass_bus.ctl.pass  <= pass_type;
    pass_bus.ctl.start <= 1'b1;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
    @(posedge clk);
    check(busy == (pass_type == PASS_D), $sformatf("busy follows the start of pass %0d", pass_type
          ));
  endtask

  task automatic wait_not_busy(input string what);
    int waited = 0;
    while (busy && waited < 2000000) begin
      @(posedge clk);
      waited++;
    end
    check(!busy && u_mem.outstanding() == 0, $sformatf(
          "%s: busy falls after the last write response", what));
  endtask

  // Power pixel (row, pixel) from the arithmetic specification: powers
  // summed along azimuth, then those sums along range, then the scale
  function automatic fp32_t power_pixel(int row, int pixel);
    int n_p = 1 << cfg.log2_np;
    fp32_t total = '0;
    for (int i = 0; i < fmt.looks_rg; i++) begin
      int r = fmt.looks_rg * row + i;
      fp32_t sum = '0;
      for (int t = 0; t < fmt.looks_az; t++) begin
        int j = fmt.looks_az * pixel + t;
        cplx_t x = lines[r][(j+cfg.az_start)%n_p];
        fp32_t p = out_ref_add(out_ref_mul(x.re, x.re), out_ref_mul(x.im, x.im));
        sum = (t == 0) ? p : out_ref_add(sum, p);
      end
      total = (i == 0) ? sum : out_ref_add(total, sum);
    end
    return out_ref_mul(total, fmt.scale);
  endfunction

  // Expected bytes of the whole image, and whether a pixel saturates
  function automatic void expected_image(ref byte unsigned expected[addr_t]);
    int n_p = 1 << cfg.log2_np;
    int e = element_bytes();
    sat_expected = 0;
    for (int row = 0; row < image_rows(); row++) begin
      for (int pixel = 0; pixel < row_pixels(); pixel++) begin
        addr_t addr = cfg.out_base + addr_t'(row) * addr_t'(cfg.out_stride) + addr_t'(e * pixel);
        logic [63:0] value;
        if (fmt.fmt == FMT_SLC) begin
          value = lines[row][(pixel+cfg.az_start)%n_p];
        end else begin
          value = 64'(power_pixel(row, pixel));
          if (fmt.fmt == FMT_POWER_U16) begin
            int saturated;
            value = 64'(out_ref_u16(32'(value), saturated));
            if (saturated != 0) sat_expected = 1;
          end
        end
        for (int b = 0; b < e; b++) expected[addr+addr_t'(b)] = value[8*b+:8];
      end
    end
  endfunction

  // Every byte written, against the expected image. With complete set, every
  // byte of the image must also be present, and with errors set the bytes of
  // failed bursts may be missing.
  task automatic check_image(input string what, input bit complete, input bit errors = 0);
    int wrong = 0;
    int missing = 0;
    int present = 0;
    byte unsigned expected[addr_t];
    expected_image(expected);
    foreach (u_mem.mem[addr]) begin
      if (!expected.exists(addr) || expected[addr] != u_mem.mem[addr]) begin
        if (wrong < 5) $display("ERROR %s: byte at %h is %h", what, addr, u_mem.mem[addr]);
        wrong++;
      end else begin
        present++;
      end
    end
    if (complete) begin
      foreach (expected[addr]) begin
        if (!u_mem.mem.exists(addr)) missing++;
      end
    end
    if (errors) begin
      check(wrong == 0 && present > 0 && missing <= 512 * error_responses, $sformatf(
            "%s: %0d bytes right, %0d wrong, %0d missing after %0d error responses",
            what,
            present,
            wrong,
            missing,
            error_responses
            ));
    end else begin
      check(wrong == 0 && missing == 0 && present > 0, $sformatf(
            "%s: %0d bytes right, %0d wrong, %0d missing", what, present, wrong, missing));
    end
  endtask

  task automatic set_window();
    u_mem.window_lo = '{cfg.out_base};
    u_mem.window_hi = '{cfg.out_base + addr_t'(image_rows()) * addr_t'(cfg.out_stride)};
  endtask

  // One whole output pass
  task automatic run_pass(input string what, input bit errors = 0, input bit end_reset = 0);
    longint start_cycle;
    longint cycles;
    if ($test$plusargs("verbose")) $display("%0t pass %s", $time, what);
    make_lines();
    set_window();
    u_mem.mem.delete();
    nonfinite_seen = 0;
    sat_seen = 0;
    error_responses = 0;
    send_done = 0;
    start_pass(PASS_D, end_reset);
    start_cycle = u_mem.cycle;
    ->send_go;
    wait (send_done);
    cycles = u_mem.cycle - start_cycle;
    wait_not_busy(what);
    check_image(what, 1'b1, errors);
    check(
        nonfinite_seen == nonfinite_expected, $sformatf(
        "%s: %0d non-finite samples counted, %0d expected", what, nonfinite_seen, nonfinite_expected
        ));
    check((sat_seen != 0) == sat_expected, $sformatf(
          "%s: saturation reported %0d times, expected %0d", what, sat_seen, sat_expected));
    if (errors) check(error_responses > 0, $sformatf("%s: error responses arrived", what));
    if (stall_pct == 0 && u_mem.w_ready_pct == 100 && u_mem.aw_ready_pct == 100) begin
      $display("rate: %s took %0d cycles for %0d beats", what, cycles, beats_sent);
      check(cycles * 100 <= beats_sent * 102, $sformatf("%s: two samples per cycle", what));
    end
  endtask

  // Stop in the middle of the pass, then a whole pass
  task automatic stop_test(input string what, input addr_t base);
    cfg = '{log2_np: 9, pairs: 6, aperture: 16, az_start: 8, out_base: base, out_stride: 0};
    cfg.out_stride = random_stride();
    make_lines();
    set_window();
    u_mem.mem.delete();
    send_done  = 0;
    stop_after = 1500;
    start_pass(PASS_D);
    ->send_go;
    wait (send_done);
    stop_after = -1;
    repeat (20) @(posedge clk);
    pass_bus.ctl.stop <= 1'b1;
    @(posedge clk);
    pass_bus.ctl.stop <= 1'b0;
    wait_not_busy(what);
    check_image(what, 1'b0);
    cfg.out_base = base + 40'h1_0000_0000;
    run_pass({"after ", what});
  endtask

  // Reset in the middle of a pass, then a whole pass
  task automatic reset_test(input string what, input addr_t base);
    cfg = '{log2_np: 9, pairs: 6, aperture: 16, az_start: 8, out_base: base, out_stride: 0};
    cfg.out_stride = random_stride();
    make_lines();
    set_window();
    send_done = 0;
    start_pass(PASS_D);
    fork
      ->send_go;
      begin
        // The stream source is reset with the unit, so it drops its beat
        repeat (700) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        stop_after = 0;
        wait (send_done);
      end
    join
    @(posedge clk);
    check(!busy && !stream.ready && !wr.aw_valid && !wr.w_valid, {
          what, ": busy, ready and the write port low in reset"});
    stop_after   = -1;
    cfg.out_base = base + 40'h1_0000_0000;
    run_pass({"after ", what}, 1'b0, 1'b1);
  endtask

  function automatic addr_t random_base();
    return {addr_t'($urandom_range(255)) << 32, $urandom()} & ~addr_t'(63);
  endfunction

  // Scale of a power pass: uint16 pixels land around 2^10 to 2^17, so some
  // saturate, and a few scales are negative or 1.0
  function automatic fp32_t random_scale();
    int pick = $urandom_range(9);
    if (pick == 0) return FP_ONE;
    if (pick == 1 && fmt.fmt == FMT_POWER_U16) return {1'b1, 8'd120, 23'($urandom)};
    if (fmt.fmt == FMT_POWER_FP32) return {1'b0, 8'($urandom_range(140, 110)), 23'($urandom)};
    return {1'b0, 8'(127 - $urandom_range(20, 4)), 23'($urandom)};
  endfunction

  initial begin
    pass_bus.ctl = '0;
    void'($value$plusargs("passes=%d", random_passes));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // A pass of another type leaves the unit idle
    cfg = '{
        log2_np: 8,
        pairs: 2,
        aperture: 0,
        az_start: 0,
        out_base: 40'h10_0000_0000,
        out_stride: 2048
    };
    start_pass(PASS_A);

    // Trims and layouts
    cfg = '{
        log2_np: 8,
        pairs: 3,
        aperture: 0,
        az_start: 0,
        out_base: 40'h10_0000_0000,
        out_stride: 2048
    };
    run_pass("no overlap");
    cfg = '{
        log2_np: 8,
        pairs: 3,
        aperture: 40,
        az_start: 100,
        out_base: 40'h10_0000_0FC0,
        out_stride: 2176
    };
    run_pass("start past the overlap");
    cfg = '{
        log2_np: 9,
        pairs: 4,
        aperture: 64,
        az_start: 24,
        out_base: 40'hAB_CDEF_0040,
        out_stride: 4096
    };
    run_pass("start inside the overlap");
    cfg = '{
        log2_np: 8,
        pairs: 2,
        aperture: 0,
        az_start: 1,
        out_base: 40'h00_0000_0F00,
        out_stride: 2048
    };
    run_pass("no overlap, start 1");
    cfg = '{
        log2_np: 8,
        pairs: 2,
        aperture: 8,
        az_start: 255,
        out_base: 40'h00_0001_0000,
        out_stride: 2240
    };
    run_pass("start at the line end");
    cfg = '{
        log2_np: 12,
        pairs: 2,
        aperture: 1000,
        az_start: 1523,
        out_base: 40'h00_0100_07C0,
        out_stride: 24832
    };
    run_pass("long lines");

    // Random trims, strides and bases
    for (int i = 0; i < random_passes; i++) begin
      int n_p;
      cfg.log2_np = $urandom_range(10, 8);
      n_p = 1 << cfg.log2_np;
      cfg.pairs = $urandom_range(4, 1);
      cfg.aperture = 8 * $urandom_range(n_p / 16 - 1);
      cfg.az_start = $urandom_range(n_p - 1);
      cfg.out_stride = 64 * ((n_p - cfg.aperture) / 8 + $urandom_range(3));
      cfg.out_base = {addr_t'($urandom_range(255)) << 32, $urandom()} & ~addr_t'(63);
      run_pass($sformatf("random %0d", i));
    end

    // Worked example of the specification on small integers, with ties
    fmt = '{FMT_POWER_U16, 2, 3, 32'h3F00_0000, DATA_SMALL};
    cfg = '{
        log2_np: 8,
        pairs: 4,
        aperture: 8,
        az_start: 0,
        out_base: 40'h0A_0000_0000,
        out_stride: 0
    };
    cfg.out_stride = random_stride();
    run_pass("uint16 ties");
    fmt.fmt = FMT_POWER_FP32;
    cfg.out_stride = random_stride();
    run_pass("binary32 small values");

    // Every look count on both axes, formats in turn, random trims
    for (int looks_rg = 1; looks_rg <= 8; looks_rg++) begin
      for (int looks_az = 1; looks_az <= 8; looks_az++) begin
        fmt.fmt = ((looks_rg + looks_az) % 2 == 1) ? FMT_POWER_FP32 : FMT_POWER_U16;
        fmt.looks_rg = looks_rg;
        fmt.looks_az = looks_az;
        fmt.data = DATA_RANDOM;
        fmt.scale = random_scale();
        cfg.log2_np = 8;
        cfg.pairs = $urandom_range(9, 4);
        cfg.aperture = 8 * $urandom_range(15);
        cfg.az_start = $urandom_range(255);
        cfg.out_base = random_base();
        cfg.out_stride = random_stride();
        run_pass($sformatf("looks %0d x %0d", looks_rg, looks_az));
      end
    end

    // Random power passes on longer lines
    for (int i = 0; i < random_passes; i++) begin
      int n_p;
      fmt.fmt = $urandom_range(1) ? FMT_POWER_FP32 : FMT_POWER_U16;
      fmt.looks_rg = $urandom_range(8, 1);
      fmt.looks_az = $urandom_range(8, 1);
      fmt.scale = random_scale();
      cfg.log2_np = $urandom_range(10, 8);
      n_p = 1 << cfg.log2_np;
      cfg.pairs = $urandom_range(6, 4);
      cfg.aperture = 8 * $urandom_range(n_p / 16 - 1);
      cfg.az_start = $urandom_range(n_p - 1);
      cfg.out_base = random_base();
      cfg.out_stride = random_stride();
      run_pass($sformatf("random power %0d", i));
    end

    // Heavy backpressure on the write port, so the queues fill up to the
    // margins
    u_mem.aw_ready_pct = 15;
    u_mem.w_ready_pct = 15;
    stall_pct = 0;
    for (int i = 0; i < 3; i++) begin
      fmt = '{
          i == 0 ? FMT_SLC : i == 1 ? FMT_POWER_U16 : FMT_POWER_FP32,
          1,
          1,
          FP_ONE,
          DATA_RANDOM
      };
      if (i != 0) fmt.scale = random_scale();
      cfg = '{
          log2_np: 10,
          pairs: 4,
          aperture: 64,
          az_start: 700,
          out_base: random_base(),
          out_stride: 0
      };
      cfg.out_stride = random_stride();
      run_pass($sformatf("slow writes %0d", i));
    end
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct = 70;
    stall_pct = 20;

    // Error responses on some bursts
    fmt = '{FMT_POWER_FP32, 2, 2, FP_ONE, DATA_RANDOM};
    cfg = '{
        log2_np: 9,
        pairs: 4,
        aperture: 64,
        az_start: 100,
        out_base: 40'h0B_0000_0000,
        out_stride: 1024
    };
    u_mem.error_byte[cfg.out_base+addr_t'(64)] = 1'b1;
    u_mem.error_byte[cfg.out_base+addr_t'(2*1024+320)] = 1'b1;
    run_pass("write errors", 1'b1);
    u_mem.error_byte.delete();
    fmt = '{FMT_SLC, 1, 1, FP_ONE, DATA_RANDOM};
    cfg.out_stride = random_stride();
    u_mem.error_byte[cfg.out_base+addr_t'(4096)] = 1'b1;
    run_pass("SLC write errors", 1'b1);
    u_mem.error_byte.delete();

    // Full rate with no stalls on either side
    stall_pct = 0;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    cfg = '{
        log2_np: 10,
        pairs: 8,
        aperture: 64,
        az_start: 32,
        out_base: 40'h02_0000_0000,
        out_stride: 8192
    };
    run_pass("rate");
    fmt = '{FMT_POWER_U16, 1, 1, 32'h3B80_0000, DATA_RANDOM};
    run_pass("uint16 rate");
    fmt = '{FMT_POWER_FP32, 3, 5, FP_ONE, DATA_RANDOM};
    cfg.out_stride = random_stride();
    run_pass("binary32 3 x 5 rate");
    fmt = '{FMT_SLC, 1, 1, FP_ONE, DATA_RANDOM};
    stall_pct = 20;
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct = 60;

    // Stop and reset in the middle of a pass, SLC and power
    stop_test("stop", 40'h03_0000_0000);
    reset_test("reset", 40'h05_0000_0000);
    fmt = '{FMT_POWER_FP32, 3, 2, FP_ONE, DATA_RANDOM};
    stop_test("binary32 stop", 40'h07_0000_0000);
    fmt = '{FMT_POWER_U16, 2, 5, 32'h3A80_0000, DATA_RANDOM};
    reset_test("uint16 reset", 40'h09_0000_0000);

    check(u_mem.violations == 0, "memory model saw no protocol error");
    $display("tb_out: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_out failed");
    $finish;
  end

  initial begin
    #20ms;
    $display("tb_out: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_out timed out");
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME    ("tb_out"),
      .LIMIT   (64'd1_300_000),
      .RUNS_ARG("passes"),
      .RUNS    (8)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
