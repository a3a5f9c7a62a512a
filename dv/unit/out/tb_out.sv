// Unit testbench of lip_out: output passes with random stalls, checked byte
// by byte against the image computed here from the trim and layout rules
module tb_out;
  import lip_pkg::*;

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

  pass_cfg_t cfg;
  cplx_t lines[int][$];
  int stall_pct = 20;
  int stop_after = -1;
  int nonfinite_expected;
  int nonfinite_seen;
  longint beats_sent;

  always @(posedge clk) begin
    if (rst_n) nonfinite_seen <= nonfinite_seen + int'(evt.nonfinite);
  end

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

  // Line content and the count of non-finite samples in the kept part
  function automatic void make_lines();
    int n_p = 1 << cfg.log2_np;
    lines.delete();
    nonfinite_expected = 0;
    for (int r = 0; r < 2 * cfg.pairs; r++) begin
      for (int k = 0; k < n_p; k++) begin
        cplx_t value;
        value.re = random_word();
        value.im = random_word();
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

  task automatic start_pass(input pass_t pass_type);
    job_prm_t prm;
    prm = '0;
    prm.log2_np = log2n_t'(cfg.log2_np);
    prm.aperture = 15'(cfg.aperture);
    prm.az_start = index_t'(cfg.az_start);
    prm.out_base = cfg.out_base;
    prm.out_stride = cfg.out_stride;
    prm.out_fmt = FMT_SLC;
    @(posedge clk);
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

  // Every byte written, against the image of the kept samples. With
  // complete set, every kept sample must also be present.
  task automatic check_image(input string what, input bit complete);
    int n_p = 1 << cfg.log2_np;
    int keep = n_p - cfg.aperture;
    int wrong = 0;
    int missing = 0;
    int present = 0;
    byte unsigned expected[addr_t];
    for (int r = 0; r < 2 * cfg.pairs; r++) begin
      for (int j = 0; j < keep; j++) begin
        addr_t addr = cfg.out_base + addr_t'(r) * addr_t'(cfg.out_stride) + addr_t'(8 * j);
        logic [63:0] value = lines[r][(j+cfg.az_start)%n_p];
        for (int b = 0; b < 8; b++) expected[addr+addr_t'(b)] = value[8*b+:8];
      end
    end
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
    check(wrong == 0 && missing == 0 && present > 0, $sformatf(
          "%s: %0d bytes right, %0d wrong, %0d missing", what, present, wrong, missing));
  endtask

  task automatic set_window();
    u_mem.window_lo = '{cfg.out_base};
    u_mem.window_hi = '{cfg.out_base + addr_t'(2 * cfg.pairs) * addr_t'(cfg.out_stride)};
  endtask

  // One whole output pass
  task automatic run_pass(input string what);
    longint start_cycle;
    longint cycles;
    make_lines();
    set_window();
    u_mem.mem.delete();
    nonfinite_seen = 0;
    send_done = 0;
    start_pass(PASS_D);
    start_cycle = u_mem.cycle;
    ->send_go;
    wait (send_done);
    cycles = u_mem.cycle - start_cycle;
    wait_not_busy(what);
    check_image(what, 1'b1);
    check(
        nonfinite_seen == nonfinite_expected, $sformatf(
        "%s: %0d non-finite samples counted, %0d expected", what, nonfinite_seen, nonfinite_expected
        ));
    if (stall_pct == 0) begin
      $display("rate: %s took %0d cycles for %0d beats", what, cycles, beats_sent);
      check(cycles * 100 <= beats_sent * 102, $sformatf("%s: two samples per cycle", what));
    end
  endtask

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
    stall_pct = 20;
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct = 60;

    // Stop in the middle of the pass, then a whole pass
    cfg = '{
        log2_np: 9,
        pairs: 6,
        aperture: 16,
        az_start: 8,
        out_base: 40'h03_0000_0000,
        out_stride: 4096
    };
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
    wait_not_busy("stop");
    check_image("stop", 1'b0);
    cfg.out_base = 40'h04_0000_0000;
    run_pass("after stop");

    // Reset in the middle of a pass, then a whole pass
    cfg = '{
        log2_np: 9,
        pairs: 6,
        aperture: 16,
        az_start: 8,
        out_base: 40'h05_0000_0000,
        out_stride: 4096
    };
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
        rst_n <= 1'b1;
      end
    join
    @(posedge clk);
    check(!busy, "reset clears busy");
    stop_after   = -1;
    cfg.out_base = 40'h06_0000_0000;
    run_pass("after reset");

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

endmodule
