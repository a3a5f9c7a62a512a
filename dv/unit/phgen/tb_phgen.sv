// Unit testbench of lip_phgen, its sincos and its geometry engine
`include "dv/unit/common/tb_watchdog.svh"

module tb_phgen #(
    parameter int BUILD = 0
);
  import lip_pkg::*;

  localparam int SINCOS_LAT = 22;

  import "DPI-C" function void ref_sincos(
    input  int unsigned phase,
    output int unsigned cos_word,
    output int unsigned sin_word
  );
  import "DPI-C" function int ref_sincos_libm_milli(
    input int unsigned phase,
    input int unsigned cos_word,
    input int unsigned sin_word
  );
  import "DPI-C" function longint unsigned ref_chirp_phase(
    input longint unsigned a,
    input int unsigned chirp_len,
    input int unsigned index
  );
  import "DPI-C" function void ref_geometry(
    input int unsigned bin,
    input int unsigned log2_np,
    input int unsigned beta,
    input int unsigned dc_frac,
    input int unsigned dc_ambig,
    input longint unsigned phase0,
    input longint unsigned phase1,
    input longint unsigned cell0,
    output int unsigned win_idx,
    output longint unsigned phase_start,
    output longint unsigned phase_slope,
    output longint unsigned shift_start_low,
    output int unsigned shift_start_high,
    output longint unsigned shift_slope
  );
  import "DPI-C" function int unsigned ref_fp_mul(
    input int unsigned a,
    input int unsigned b
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int reported = 0;

  localparam int FAIL_LIMIT = 1000;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      reported++;
      if (reported <= 10) begin
        $display("ERROR: %s", what);
        $fflush();
      end

      // A broken lane fails every later check too, and some faults make the
      // simulation itself very slow, so the run ends here
      if (failed >= FAIL_LIMIT) begin
        $display("phgen: %0d passed, %0d failed", passed, failed);
        $fatal(1, "phgen: stopped after %0d failures", failed);
      end
    end
  endtask

  // Sincos alone
  logic [31:0] sc_phase;
  cplx_t sc_phasor;

  lip_phgen_sincos u_sincos (
      .clk   (clk),
      .phase (sc_phase),
      .phasor(sc_phasor)
  );

  task automatic test_sincos(int count);
    logic [31:0] phases[$];
    int worst = 0;
    for (int corner = 0; corner < 16; corner++) begin
      phases.push_back(32'(corner) << 28);
      phases.push_back((32'(corner) << 28) - 1);
      phases.push_back((32'(corner) << 28) + 1);
    end
    for (int point = 0; point < 4096; point++) phases.push_back({12'(point), 20'h0});
    for (int index = 0; index < count; index++) phases.push_back($urandom);
    for (int index = 0; index < phases.size() + SINCOS_LAT; index++) begin
      @(posedge clk);
      if (index < phases.size()) sc_phase <= phases[index];
      if (index >= SINCOS_LAT + 1) begin
        int unsigned cos_word;
        int unsigned sin_word;
        int unsigned phase = phases[index-SINCOS_LAT-1];
        int error;
        ref_sincos(phase, cos_word, sin_word);
        check(sc_phasor.re == cos_word && sc_phasor.im == sin_word, $sformatf(
              "sincos %h: got %h %h, expected %h %h",
              phase,
              sc_phasor.re,
              sc_phasor.im,
              cos_word,
              sin_word
              ));
        error = ref_sincos_libm_milli(phase, sc_phasor.re, sc_phasor.im);
        if (error > worst) worst = error;
        check(error <= 1000, $sformatf("sincos %h: %0d milli-ulp from libm", phase, error));
      end
    end
    $display("sincos: worst error %0d milli-ulp over %0d phases", worst, phases.size());
  endtask

  // Geometry engine alone
  typedef struct {
    log2n_t log2_np;
    logic [31:0] beta;
    logic [31:0] dc_frac;
    logic [7:0] dc_ambig;
    logic [63:0] phase0;
    logic [63:0] phase1;
    logic [63:0] cell0;
  } geometry_t;

  geometry_t geo_cfg;
  logic geo_start = 1'b0;
  index_t geo_bin;
  logic geo_done;
  index_t geo_win_idx;
  logic [63:0] geo_phase_start;
  logic [63:0] geo_phase_slope;
  logic [95:0] geo_shift_start;
  logic [63:0] geo_shift_slope;
  logic [63:0] geo_x;
  logic [64:0] geo_root;

  lip_phgen_geo u_geo (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (geo_start),
      .bin        (geo_bin),
      .log2_np    (geo_cfg.log2_np),
      .beta       (geo_cfg.beta),
      .dc_frac    (geo_cfg.dc_frac),
      .dc_ambig   (geo_cfg.dc_ambig),
      .phase0     (geo_cfg.phase0),
      .phase1     (geo_cfg.phase1),
      .cell0      (geo_cfg.cell0),
      .done       (geo_done),
      .win_idx    (geo_win_idx),
      .phase_start(geo_phase_start),
      .phase_slope(geo_phase_slope),
      .shift_start(geo_shift_start),
      .shift_slope(geo_shift_slope),
      .x_out      (geo_x),
      .root_out   (geo_root)
  );

  function automatic geometry_t make_geometry(int log2_np, real beta, real dc, int ambig,
                                              real range_cycles, real cell_cycles, real cells);
    geometry_t cfg;
    cfg.log2_np = log2n_t'(log2_np);
    cfg.beta = 32'($rtoi(beta * 4294967296.0));
    cfg.dc_frac = 32'($rtoi(dc * 4294967296.0));
    cfg.dc_ambig = 8'(ambig);
    cfg.phase0 = {32'($rtoi(range_cycles)), 32'($urandom)};
    cfg.phase1 = {32'($rtoi(cell_cycles)), 32'($urandom)};
    cfg.cell0 = {32'($rtoi(cells)), 32'($urandom)};
    return cfg;
  endfunction

  int slopes_saturated = 0;

  task automatic test_geometry(geometry_t cfg, int bin_step, output int max_cycles);
    int bin_count = 1 << cfg.log2_np;
    max_cycles = 0;
    geo_cfg = cfg;
    for (int bin = 0; bin < bin_count; bin += bin_step) begin
      int unsigned win_idx;
      longint unsigned phase_start;
      longint unsigned phase_slope;
      longint unsigned shift_low;
      int unsigned shift_high;
      longint unsigned shift_slope;
      int cycles = 0;
      ref_geometry(bin, cfg.log2_np, cfg.beta, cfg.dc_frac, 32'(cfg.dc_ambig), cfg.phase0,
                   cfg.phase1, cfg.cell0, win_idx, phase_start, phase_slope, shift_low, shift_high,
                   shift_slope);
      @(posedge clk);
      geo_start <= 1'b1;
      geo_bin   <= index_t'(bin);
      @(posedge clk);
      geo_start <= 1'b0;
      do begin
        @(posedge clk);
        cycles++;
      end while (!geo_done && cycles < 1000);
      if (cycles > max_cycles) max_cycles = cycles;
      if (shift_slope == 64'hFFFF_FFFF_FFFF_FFFF) slopes_saturated++;
      check(
          geo_done && geo_win_idx == index_t'(win_idx) && geo_phase_start == phase_start &&
                geo_phase_slope == phase_slope && geo_shift_start == {shift_high, shift_low} &&
                geo_shift_slope == shift_slope,
          $sformatf(
          "bin %0d: idx %0d F0 %h F1 %h H0 %h H1 %h, expected %0d %h %h %h%h %h",
          bin,
          geo_win_idx,
          geo_phase_start,
          geo_phase_slope,
          geo_shift_start,
          geo_shift_slope,
          win_idx,
          phase_start,
          phase_slope,
          shift_high,
          shift_low,
          shift_slope
          ));
    end
  endtask

  // Whole unit
  logic busy;
  lip_pass_if pass_bus ();
  lip_stream_if #(.LANES(1)) table_bus ();
  lip_stream_if #(.LANES(1)) chirp_bus ();
  lip_phasor_if phasor_bus ();
  lip_shift_if shift_bus ();

  lip_phasor_if phasor1_bus ();
  lip_phasor_if phasor2_bus ();
  lip_phasor_if phasor3_bus ();

  lip_phgen #(
      .LOG2_N(LOG2_N_MAX),
      .BUILD (BUILD)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .pass    (pass_bus),
      .busy    (busy),
      .table_in(table_bus),
      .chirp   (chirp_bus),
      .phasor  (phasor_bus),
      .shift   (shift_bus),
      .phasor1 (phasor1_bus),
      .phasor2 (phasor2_bus),
      .phasor3 (phasor3_bus)
  );

  int ready_pct = 70;
  int valid_pct = 80;
  cplx_t table_queue[$];
  logic table_last[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      table_bus.valid  <= 1'b0;
      chirp_bus.ready  <= 1'b0;
    end else begin
      chirp_bus.ready <= $urandom_range(0, 99) < ready_pct;
      if (table_bus.valid && table_bus.ready) begin
        void'(table_queue.pop_front());
        void'(table_last.pop_front());
      end
      if (!table_bus.valid || table_bus.ready) begin
        table_bus.valid <= table_queue.size() > 0 && $urandom_range(0, 99) < valid_pct;
        if (table_queue.size() > 0) begin
          table_bus.data[0] <= table_queue[0];
          table_bus.last <= table_last[0];
          table_bus.eop <= table_last[0];
          table_bus.tag <= '0;
        end
      end
    end
  end

  // Shift words go into one slot per bin, as in lip_rcmc. A slot frees when
  // the first beat of its line is taken, and that beat waits for its word,
  // so the phasor sink stands in for the issue side of lip_rcmc.
  int shift_ready_pct = 70;
  logic shift_allow;
  logic [3:0] slot_loaded;
  logic [1:0] slot_next;
  logic phasor_take;
  logic first_of_line;
  int phasor_beats;
  int line_pairs = 1;
  int pass_beats = 0;
  int shift_waits;
  int geometry_waits;

  assign first_of_line = (phasor_beats / 4) % line_pairs == 0;
  assign phasor_bus.ready = phasor_take && (!first_of_line || slot_loaded[phasor_beats%4]);
  assign shift_bus.ready = shift_allow && !slot_loaded[slot_next];

  always @(posedge clk) begin
    if (!rst_n || pass_bus.ctl.start || pass_bus.ctl.stop) begin
      phasor_take <= 1'b0;
      shift_allow <= 1'b0;
      slot_loaded <= '0;
      slot_next <= '0;
      phasor_beats <= 0;
      shift_waits <= 0;
      geometry_waits <= 0;
    end else begin
      phasor_take <= $urandom_range(0, 99) < ready_pct;
      shift_allow <= $urandom_range(0, 99) < shift_ready_pct;
      if (phasor_bus.valid && phasor_take && first_of_line && !slot_loaded[phasor_beats%4]) begin
        shift_waits <= shift_waits + 1;
      end

      // A cycle between the first and the last beat of the pass in which
      // the sink would take a beat and none is taken
      if (phasor_take && phasor_beats > 0 && phasor_beats < pass_beats &&
          !(phasor_bus.valid && phasor_bus.ready)) begin
        geometry_waits <= geometry_waits + 1;
      end
      if (phasor_bus.valid && phasor_bus.ready) begin
        phasor_beats <= phasor_beats + 1;
        if (first_of_line) slot_loaded[phasor_beats%4] <= 1'b0;
      end
      if (shift_bus.valid && shift_bus.ready) begin
        slot_loaded[slot_next] <= 1'b1;
        slot_next <= slot_next + 2'd1;
      end
    end
  end

  task automatic start_pass(pass_t pass_type, job_prm_t prm);
    pass_ctl_t ctl = '0;
    ctl.start = 1'b1;
    ctl.pass  = pass_type;
    ctl.prm   = prm;
    @(posedge clk);
    pass_bus.ctl <= ctl;
    @(posedge clk);
    pass_bus.ctl.start <= 1'b0;
  endtask

  function automatic fp32_t random_window();
    return {1'b0, 8'($urandom_range(110, 126)), 23'($urandom)};
  endfunction

  task automatic test_pass_r(int log2_nr, int chirp_len, bit replica, longint unsigned a);
    job_prm_t prm = '0;
    cplx_t expected[$];
    int received = 0;
    int line_len = 1 << log2_nr;
    reported = 0;
    prm.log2_nr = log2n_t'(log2_nr);
    prm.chirp_len = 15'(chirp_len);
    prm.replica = replica;
    prm.geo[0] = a[31:0];
    prm.geo[1] = a[63:32];
    for (int index = 0; index < line_len; index++) begin
      cplx_t sample = '0;
      cplx_t want = '0;
      if (index < chirp_len) begin
        if (replica) begin
          sample = {$urandom, $urandom};
          want   = sample;
        end else begin
          int unsigned cos_word;
          int unsigned sin_word;
          sample.re = random_window();
          ref_sincos(32'(ref_chirp_phase(a, chirp_len, index) >> 32), cos_word, sin_word);
          want.re = ref_fp_mul(cos_word, sample.re);
          want.im = ref_fp_mul(sin_word, sample.re);
        end
        table_queue.push_back(sample);
        table_last.push_back(index == chirp_len - 1);
      end
      expected.push_back(want);
    end
    start_pass(PASS_R, prm);
    for (int waited = 0; received < line_len && waited < 50 * line_len + 10000; waited++) begin
      @(posedge clk);
      if (chirp_bus.valid && chirp_bus.ready) begin
        bit is_last = received == line_len - 1;
        check(
            chirp_bus.data[0] == expected[received] && chirp_bus.last == is_last &&
                  chirp_bus.eop == is_last,
            $sformatf(
            "chirp %0d: got %h last %b, expected %h",
            received,
            chirp_bus.data[0],
            chirp_bus.last,
            expected[received]
            ));
        received++;
      end
    end
    check(received == line_len, "pass R line incomplete");
    repeat (3) @(posedge clk);
    check(!busy && table_queue.size() == 0, "pass R did not finish cleanly");
  endtask

  int phasor_span;
  int lines_over;

  // Geometry time of a group inside the unit, from the start of its first
  // bin to the done of its last
  int probe_cycle = 0;
  int group_geo_cycles = 0;

  always @(posedge clk) probe_cycle <= probe_cycle + 1;

  // The gate-level run of this testbench has no internal names to probe
`ifndef GLS_UNIT_LOG2_N
  if (BUILD == BUILD_RD) begin : g_rd_probe
    int group_first = 0;

    always @(posedge clk) begin
      if (dut.geo_start && dut.geo_bin_number[1:0] == 2'd0) group_first <= probe_cycle;
      if (dut.geo_done && dut.geo_bin_number[1:0] == 2'd3 &&
          probe_cycle - group_first + 1 > group_geo_cycles) begin
        group_geo_cycles <= probe_cycle - group_first + 1;
      end
    end
  end
`endif

  task automatic test_pass_c(int log2_nr, int chirp_len, geometry_t cfg, int stop_after,
                             output int cycles);
    job_prm_t prm = '0;
    int groups = (1 << cfg.log2_np) / 4;
    int pairs = ((1 << log2_nr) - chirp_len) / 2;
    int beats = groups * pairs * 4;
    int received = 0;
    int shifts = 0;
    int first_cycle = 0;
    int unsigned bin_idx[4];
    longint unsigned bin_start[4];
    longint unsigned bin_slope[4];
    reported = 0;
    prm.log2_nr = log2n_t'(log2_nr);
    prm.log2_np = cfg.log2_np;
    prm.chirp_len = 15'(chirp_len);
    prm.geo[2] = cfg.beta;
    prm.geo[3] = cfg.dc_frac;
    prm.geo[4] = 32'(cfg.dc_ambig);
    {prm.geo[6], prm.geo[5]} = cfg.phase0;
    {prm.geo[8], prm.geo[7]} = cfg.phase1;
    {prm.geo[10], prm.geo[9]} = cfg.cell0;
    line_pairs = pairs;
    pass_beats = beats;
    lines_over = 0;
    start_pass(PASS_C, prm);
    cycles = 0;
    while (received < beats && cycles < 50 * beats + 10000) begin
      @(posedge clk);
      cycles++;
      if (stop_after > 0 && received == stop_after) begin
        pass_bus.ctl.stop <= 1'b1;
        @(posedge clk);
        pass_bus.ctl.stop <= 1'b0;
        repeat (3) @(posedge clk);
        check(!busy && !phasor_bus.valid && !shift_bus.valid, "phgen still active after stop");
        return;
      end
      if (shift_bus.valid && shift_bus.ready) begin
        int unsigned idx;
        longint unsigned phase_start;
        longint unsigned phase_slope;
        longint unsigned shift_low;
        int unsigned shift_high;
        longint unsigned shift_slope;
        ref_geometry(shifts, cfg.log2_np, cfg.beta, cfg.dc_frac, 32'(cfg.dc_ambig), cfg.phase0,
                     cfg.phase1, cfg.cell0, idx, phase_start, phase_slope, shift_low, shift_high,
                     shift_slope);
        check(shifts < 4 * groups && shift_bus.start == {shift_high, shift_low} &&
                  shift_bus.slope == shift_slope && shift_bus.tag == {6'(shifts / 4), 2'(shifts % 4)},
              $sformatf(
              "shift word %0d: got H0 %h H1 %h tag %h, expected %h%h %h",
              shifts,
              shift_bus.start,
              shift_bus.slope,
              shift_bus.tag,
              shift_high,
              shift_low,
              shift_slope
              ));
        if (shift_high > 64 || (shift_high == 64 && shift_low != 0)) lines_over++;
        shifts++;
      end
      if (phasor_bus.valid && phasor_bus.ready) begin
        int group = received / (pairs * 4);
        int pair = (received / 4) % pairs;
        int bin = received % 4;
        bit is_last = pair == pairs - 1 && bin == 3;
        bit ok;
        if (received % (pairs * 4) == 0) begin
          for (int other = 0; other < 4; other++) begin
            longint unsigned shift_low;
            int unsigned shift_high;
            longint unsigned shift_slope;
            ref_geometry(4 * group + other, cfg.log2_np, cfg.beta, cfg.dc_frac, 32'(cfg.dc_ambig),
                         cfg.phase0, cfg.phase1, cfg.cell0, bin_idx[other], bin_start[other],
                         bin_slope[other], shift_low, shift_high, shift_slope);
          end
        end
        ok = phasor_bus.last == is_last && phasor_bus.tag == {6'(group), 2'(bin)};
        for (int lane = 0; lane < 2; lane++) begin
          int unsigned cos_word;
          int unsigned sin_word;
          longint unsigned phase = bin_start[bin] + longint'(2 * pair + lane) * bin_slope[bin];
          ref_sincos(32'(phase >> 32), cos_word, sin_word);
          ok = ok && phasor_bus.phasor[lane].re == cos_word &&
              phasor_bus.phasor[lane].im == sin_word &&
              phasor_bus.win_idx[lane] == index_t'(bin_idx[bin]);
        end
        if (received == 0) first_cycle = cycles;
        phasor_span = cycles - first_cycle + 1;
        check(ok, $sformatf(
              "phasor beat %0d (group %0d pair %0d bin %0d): got %h idx %0d",
              received,
              group,
              pair,
              bin,
              phasor_bus.phasor,
              phasor_bus.win_idx[0]
              ));
        received++;
      end
    end
    repeat (3) @(posedge clk);
    check(received == beats && !busy, $sformatf(
          "pass C ended after %0d of %0d beats", received, beats));
    check(shifts == 4 * groups && !shift_bus.valid, $sformatf(
          "pass C gave %0d shift words for %0d lines", shifts, 4 * groups));
  endtask

`include "tb_phgen_cs.svh"

  initial begin
    int cycles;
    int worst_cycles;
    bit slow;
    geometry_t cfg;
    pass_bus.ctl = '0;
    sc_phase = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (BUILD == BUILD_CS) begin
      run_cs();
      $display("phgen: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "phgen test failed");
      $finish;
    end

    // Sincos, bit-exact and against libm
    slow = $test$plusargs("slow");
    test_sincos(slow ? 1000000 : 20000);

    // Geometry over whole bands, the centroid near +PRF/2 and -PRF/2 with ambiguity
    test_geometry(make_geometry(10, 0.0083, 0.1, 0, 5.5e7, 80.3, 680000.0), slow ? 1 : 17,
                  worst_cycles);
    test_geometry(make_geometry(10, 0.05, 0.5 - 1.0 / 1048576.0, 2, 1.2e8, 1500.0, 2.0e6), 1,
                  cycles);
    if (cycles > worst_cycles) worst_cycles = cycles;
    test_geometry(make_geometry(10, 0.04, -0.5, -3, 3.0e7, 33.0, 1.0e5), slow ? 1 : 3, cycles);
    if (cycles > worst_cycles) worst_cycles = cycles;
    test_geometry(make_geometry(14, 0.45, 0.4, 1, 2.0e6, 12.5, 5.0e4), slow ? 1 : 61, cycles);
    if (cycles > worst_cycles) worst_cycles = cycles;
    // Firmware breaks the limit on x for the top fifth of the band, so S saturates
    slopes_saturated = 0;
    test_geometry(make_geometry(8, 0.32, 0.4, 2, 1.2e8, 1500.0, 300.0), 1, cycles);
    if (cycles > worst_cycles) worst_cycles = cycles;
    $display("geometry: %0d of 256 bins with S saturated", slopes_saturated);
    check(slopes_saturated > 0, "geometry: no bin reached the limit on S");
    $display("geometry: at most %0d cycles per bin", worst_cycles);
    check(worst_cycles <= 240, $sformatf("geometry engine takes %0d cycles", worst_cycles));

    // Pass R, generated chirp and replica
    test_pass_r(10, 256, 1'b0, 64'h0000_4000_1234_5678);
    test_pass_r(10, 128, 1'b1, 64'h0);
    test_pass_r(14, 8192, 1'b0, 64'hFFFF_FF80_0000_0001);

    // Pass C at full rate with the smallest groups, which may wait on geometry
    ready_pct = 100;
    shift_ready_pct = 100;
    cfg = make_geometry(8, 0.05, 0.5 - 1.0 / 1048576.0, 2, 1.2e8, 1500.0, 2.0e6);
    test_pass_c(8, 128, cfg, 0, cycles);
    $display("pass C at N_r 256, N_c 128: %0d beats in %0d cycles, %0d cycles waited on geometry",
             pass_beats, phasor_span, geometry_waits);
    check(shift_waits == 0, $sformatf("pass C waited %0d cycles for shift words", shift_waits));

    // S saturated on the top fifth of the band, so saturated and normal bins
    // share groups
    cfg = make_geometry(8, 0.32, 0.4, 2, 1.2e8, 1500.0, 300.0);
    test_pass_c(8, 128, cfg, 0, cycles);
    $display("pass C with S saturated: %0d beats in %0d cycles", pass_beats, phasor_span);

    // Smallest full-rate size, N_r = 1,024 with the longest chirp and the
    // fewest pulses, 256 beats a line, shifts on both sides of the 64-cell limit
    cfg = make_geometry(8, 0.25, 0.5 - 1.0 / 1048576.0, 2, 1.2e8, 1500.0, 300.0);
    group_geo_cycles = 0;
    test_pass_c(10, 512, cfg, 0, cycles);
    $display("pass C at N_r 1024, N_c 512: %0d beats in %0d cycles from the first, %0d cycles",
             pass_beats, phasor_span, geometry_waits);
    $display("  waited on geometry, %0d of them for a shift word", shift_waits);
`ifndef GLS_UNIT_LOG2_N
    $display("pass C at N_r 1024, N_c 512: at most %0d cycles of geometry a group",
             group_geo_cycles);
`endif
    $display("pass C at N_r 1024, N_c 512: %0d of %0d lines start above 64 cells", lines_over,
             pass_beats / 256);
    check(geometry_waits == 0, $sformatf(
          "pass C at N_r 1024 waited %0d cycles on geometry", geometry_waits));
    check(shift_waits == 0, $sformatf("pass C waited %0d cycles for shift words", shift_waits));
    check(phasor_span <= pass_beats + 16, $sformatf(
          "pass C at N_r 1024: %0d cycles for %0d beats", phasor_span, pass_beats));
    check(lines_over > 0 && lines_over < pass_beats / 256, $sformatf(
          "pass C at N_r 1024: %0d lines above 64 cells", lines_over));

    // Centroid at -PRF/2 with ambiguity -3, backpressure on both outputs
    ready_pct = 60;
    shift_ready_pct = 40;
    cfg = make_geometry(6, 0.04, -0.5, -3, 3.0e7, 33.0, 2.0e4);
    test_pass_c(9, 128, cfg, 0, cycles);

    // Pass C on 16,380-cell lines with backpressure
    cfg = make_geometry(3, 0.0083, -0.45, -1, 5.5e7, 80.3, 680000.0);
    test_pass_c(14, 4, cfg, 0, cycles);

    // Stop in the middle, then a normal pass
    cfg = make_geometry(10, 0.01, 0.2, 0, 5.0e7, 60.0, 1.0e6);
    test_pass_c(9, 64, cfg, 3000, cycles);
    test_pass_r(9, 64, 1'b0, 64'h0000_0100_0000_0000);

    check(idle_violations == 0, $sformatf(
          "CS phasor ports active in the RD build in %0d cycles", idle_violations));

    $display("phgen: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "phgen test failed");
    $finish;
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME      ("phgen"),
      .LIMIT     ((BUILD == BUILD_CS) ? 64'd2_000_000 : 64'd3_000_000),
      .SLOW_SCALE(64)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
