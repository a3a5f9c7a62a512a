// Unit testbench of lip_dce, checked against the lag-one sums computed in C
`include "dv/unit/common/tb_watchdog.svh"

module tb_dce #(
    parameter int BUILD = BUILD_RD
);
  import lip_pkg::*;

  // The CS build sees pass S1, two azimuth lines at a time
  localparam bit CS = BUILD == BUILD_CS;
  localparam pass_t RAW_PASS = CS ? PASS_S1 : PASS_A;

  localparam int LOG2_N = LOG2_N_MAX;
  localparam int BLOCK_CELLS = 64;
  localparam int DONE_TIMEOUT = 50_000;

  import "DPI-C" function void dce_scene(
    input int seed,
    input int kind,
    input int log2_nr,
    input int pulses
  );
  import "DPI-C" function int unsigned dce_sample(
    input int pulse,
    input int cell_index
  );
  import "DPI-C" function longint dce_expect(
    input int block,
    input int part
  );
  import "DPI-C" function longint dce_peak();

  typedef enum int {
    SCENE_RANDOM  = 0,
    SCENE_CORNERS = 1,
    SCENE_TONE    = 2
  } scene_t;

  typedef enum int {
    END_NORMAL,
    END_STOP_RAW,
    END_STOP_LAST,
    END_STOP_AW,
    END_STOP_PENDING,
    END_RESET_RAW,
    END_RESET_WRITE
  } ending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic busy;
  int   passed = 0;
  int   failed = 0;

  always #1.5 clk = !clk;

  lip_pass_if pass_bus ();
  lip_raw_if raw ();
  lip_wr_if wr ();

  lip_dce #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass_bus),
      .busy(busy),
      .raw(raw),
      .wr(wr)
  );

  // Pass control, with the stop pulse from either the raw driver or the
  // write watcher
  pass_ctl_t ctl_drive;
  logic raw_stop;
  logic write_stop;

  always_comb begin
    pass_bus.ctl = ctl_drive;
    pass_bus.ctl.stop = raw_stop || write_stop;
  end

  // Memory slave
  typedef struct {
    addr_t addr;
    int beats;
  } burst_s;

  byte unsigned mem[addr_t];
  int writes[addr_t];
  burst_s aw_queue[$];
  longint b_due[$];
  longint cycle = 0;
  longint last_due;
  int w_beat;
  int aw_ready_pct = 60;
  int w_ready_pct = 60;
  int b_latency_max = 150;
  int aw_count;
  int violations = 0;

  task automatic violation(input string what);
    $display("ERROR %0t: %s", $time, what);
    violations++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      aw_queue.delete();
      b_due.delete();
      w_beat   = 0;
      last_due = 0;
      wr.aw_ready <= 1'b0;
      wr.w_ready  <= 1'b0;
      wr.b_valid  <= 1'b0;
      wr.b_resp   <= RESP_OKAY;
    end else begin
      if (wr.aw_valid && wr.aw_ready) begin
        if (int'(wr.aw_addr[11:0]) + (int'(wr.aw_len) + 1) * BEAT_BYTES > PAGE_BYTES) begin
          violation($sformatf("burst at %h of %0d beats crosses 4 KB", wr.aw_addr, wr.aw_len + 1));
        end
        aw_queue.push_back('{addr: wr.aw_addr, beats: int'(wr.aw_len) + 1});
        aw_count++;
      end

      if (wr.w_valid && wr.w_ready) begin
        if (aw_queue.size() == 0) begin
          violation("W beat without a burst");
        end else begin
          addr_t beat_addr;
          beat_addr = aw_queue[0].addr + addr_t'(w_beat * BEAT_BYTES);
          if (wr.w_strb != '1) violation("partial strobes");
          for (int i = 0; i < BEAT_BYTES; i++) begin
            if (wr.w_strb[i]) begin
              mem[beat_addr+addr_t'(i)] = wr.w_data[8*i+:8];
              if (writes.exists(beat_addr + addr_t'(i))) writes[beat_addr+addr_t'(i)]++;
              else writes[beat_addr+addr_t'(i)] = 1;
            end
          end
          if (wr.w_last != (w_beat == aw_queue[0].beats - 1)) begin
            violation($sformatf("w_last on beat %0d of %0d", w_beat, aw_queue[0].beats));
          end
          if (wr.w_last) begin
            longint due;
            due = cycle + longint'($urandom_range(b_latency_max, 1));
            if (due < last_due) due = last_due;
            last_due = due;
            b_due.push_back(due);
            void'(aw_queue.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      wr.b_valid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        wr.b_valid <= 1'b1;
        void'(b_due.pop_front());
      end

      wr.aw_ready <= $urandom_range(99) < aw_ready_pct;
      wr.w_ready  <= ($urandom_range(99) < w_ready_pct) && aw_queue.size() != 0;
    end
  end

  // Busy may fall only with every burst sent and answered
  logic busy_q = 1'b0;
  logic rst_n_q = 1'b1;

  always @(posedge clk) begin
    busy_q  <= busy;
    rst_n_q <= rst_n;
    if (rst_n && busy_q && !busy && (aw_queue.size() != 0 || b_due.size() != 0 || wr.b_valid)) begin
      violation("busy fell with writes outstanding");
    end
    if (!rst_n && !rst_n_q && (busy || wr.aw_valid || wr.w_valid)) begin
      violation("busy or a valid output during reset");
    end
  end

  // Stops keyed to the write port, taken on the handshake edge itself
  typedef enum int {
    WATCH_NONE,
    WATCH_FIRST_AW,
    WATCH_PENDING_AW
  } watch_t;

  watch_t watch = WATCH_NONE;

  always @(posedge clk) begin
    write_stop <= 1'b0;
    if (rst_n) begin
      if (watch == WATCH_FIRST_AW && wr.aw_valid && wr.aw_ready) begin
        write_stop <= 1'b1;
        watch <= WATCH_NONE;
      end
      if (watch == WATCH_PENDING_AW && wr.aw_valid && !wr.aw_ready) begin
        write_stop <= 1'b1;
        watch <= WATCH_NONE;
      end
    end
  end

  function automatic longint read_word(input addr_t addr);
    longint value = 0;
    for (int i = 7; i >= 0; i--) value = (value << 8) | longint'(mem[addr+addr_t'(i)]);
    return value;
  endfunction

  // Every byte of [first, last) written exactly once with its expected value,
  // and nothing else written
  function automatic int check_results(input addr_t base, input addr_t first, input addr_t last);
    int errors = 0;
    foreach (writes[a]) begin
      if (a < first || a >= last) begin
        if (errors < 4) $display("ERROR: write at %h outside %h..%h", a, first, last);
        errors++;
      end else if (writes[a] != 1) begin
        if (errors < 4) $display("ERROR: byte %h written %0d times", a, writes[a]);
        errors++;
      end
    end
    for (addr_t a = first; a < last; a += 8) begin
      int block = int'((a - base) / 16);
      int part = int'(((a - base) / 8) % 2);
      if (!writes.exists(a)) begin
        if (errors < 4) $display("ERROR: result word at %h not written", a);
        errors++;
      end else if (read_word(a) != dce_expect(block, part)) begin
        if (errors < 4) begin
          $display("ERROR: block %0d %s got %0d expected %0d", block, part ? "im" : "re",
                   read_word(a), dce_expect(block, part));
        end
        errors++;
      end
    end
    return errors;
  endfunction

  // Polled at the falling edge, so that the next start is sampled in the first
  // cycle with busy low
  task automatic wait_idle_early(input int limit, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (!busy) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  task automatic wait_idle(input int limit, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (!busy) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  // One raw pass from start to the check. A case that ends in reset leaves
  // rst_n low, and the next case releases it in the cycle of its start. For
  // END_STOP_LAST, stop_at counts cycles after the last beat, and the next case
  // starts in the first cycle with busy low.
  typedef struct {
    string   name;
    scene_t  kind;
    int      log2_nr;
    int      pulses;
    addr_t   base;
    int      gap_pct;
    ending_t ending;
    longint  stop_at;
    int      aw_pct;
    int      w_pct;
    int      latency;
    bit      wide;
  } case_s;

  case_s cases[$];

  function automatic void add_case(input string name, input scene_t kind, input int log2_nr,
                                   input int pulses, input addr_t base, input int gap_pct,
                                   input ending_t ending = END_NORMAL, input longint stop_at = -1,
                                   input bit wide = 1'b0);
    case_s c;
    c.name = name;
    c.kind = kind;
    c.log2_nr = log2_nr;
    c.pulses = pulses;
    c.base = base;
    c.gap_pct = gap_pct;
    c.ending = ending;
    c.stop_at = stop_at;
    c.aw_pct = aw_ready_pct;
    c.w_pct = w_ready_pct;
    c.latency = b_latency_max;
    c.wide = wide;
    cases.push_back(c);
  endfunction

  task automatic run_case(input case_s c, input int seed);
    int cells = 1 << c.log2_nr;
    int errors;
    int violations_before = violations;
    longint index = 0;
    bit idle;
    bit stopped = 1'b0;
    addr_t results_end = c.base + addr_t'(cells / 4);
    addr_t page_end = (c.base | addr_t'(PAGE_BYTES - 1)) + addr_t'(1);
    // Pass S1 carries two samples a beat, so a stop keyed to a beat comes at
    // the same point of the pass after half as many beats
    longint stop_at = c.ending == END_STOP_LAST ? -1 :
        (CS && c.stop_at > 0) ? c.stop_at / 2 : c.stop_at;

    dce_scene(seed, int'(c.kind), c.log2_nr, c.pulses);
    writes.delete();
    aw_count = 0;
    aw_ready_pct = c.aw_pct;
    w_ready_pct = c.w_pct;
    b_latency_max = c.latency;

    // Stops keyed to the write port. A pending address is made certain by
    // holding aw_ready low until the stop has been given.
    if (c.ending == END_STOP_AW) watch = WATCH_FIRST_AW;
    if (c.ending == END_STOP_PENDING) begin
      watch = WATCH_PENDING_AW;
      aw_ready_pct = 0;
    end

    // Start
    ctl_drive <= '0;
    ctl_drive.start <= 1'b1;
    ctl_drive.pass <= RAW_PASS;
    ctl_drive.prm.log2_nr <= log2n_t'(c.log2_nr);
    ctl_drive.prm.log2_np <= log2n_t'($clog2(c.pulses));
    ctl_drive.prm.dce_base <= c.base;
    rst_n <= 1'b1;
    @(posedge clk);
    ctl_drive.start <= 1'b0;
    @(negedge clk);
    if (!busy) violation("busy not raised the cycle after the start");

    // Raw samples, with a stop or reset at beat stop_at. Pass A sends range
    // lines, pass S1 pairs of azimuth lines with cell 2cp + 1 on data_odd.
    @(posedge clk);
    for (int outer = 0; outer < (CS ? cells / 2 : c.pulses) && !stopped; outer++) begin
      for (int inner = 0; inner < (CS ? c.pulses : cells) && !stopped; inner++) begin
        int p = CS ? inner : outer;
        int r = CS ? 2 * outer : inner;
        bit line_end = CS ? p == c.pulses - 1 : r == cells - 1;
        bit pass_end = CS ? line_end && r == cells - 2 : line_end && p == c.pulses - 1;
        while (c.gap_pct != 0 && $urandom_range(
            99
        ) < c.gap_pct) begin
          raw.valid <= 1'b0;
          @(posedge clk);
        end
        if (index == stop_at) begin
          stopped = 1'b1;
          if (c.ending == END_STOP_RAW) begin
            // The tap still delivers the sample already taken by lip_ct
            raw_stop <= 1'b1;
            raw.valid <= 1'b1;
            raw.data <= dce_sample(p, r);
            raw.data_odd <= CS ? dce_sample(p, r + 1) : $urandom();
            raw.last <= 1'b0;
            raw.eop <= 1'b0;
            @(posedge clk);
            raw_stop  <= 1'b0;
            raw.valid <= 1'b0;
          end else begin
            rst_n <= 1'b0;
            raw.valid <= 1'b0;
          end
        end else begin
          raw.valid <= 1'b1;
          raw.data <= dce_sample(p, r);
          raw.data_odd <= CS ? dce_sample(p, r + 1) : $urandom();
          raw.last <= line_end;
          raw.eop <= pass_end;
          @(posedge clk);
          index++;
        end
      end
    end
    raw.valid <= 1'b0;
    raw.last  <= 1'b0;
    raw.eop   <= 1'b0;

    // Stop with the last samples still in the products and sums
    if (c.ending == END_STOP_LAST) begin
      repeat (c.stop_at - 1) @(posedge clk);
      raw_stop <= 1'b1;
      @(posedge clk);
      raw_stop <= 1'b0;
    end

    if (c.ending == END_STOP_PENDING) begin
      while (watch != WATCH_NONE) @(posedge clk);
      aw_ready_pct = 50;
    end

    if (c.ending == END_RESET_WRITE) begin
      while (aw_count == 0) @(posedge clk);
      rst_n <= 1'b0;
    end

    if (c.ending == END_RESET_RAW || c.ending == END_RESET_WRITE) begin
      repeat (3) @(posedge clk);
      errors = violations - violations_before;
    end else begin
      if (c.ending == END_STOP_LAST) wait_idle_early(8, idle);
      else wait_idle(c.ending == END_STOP_RAW ? 8 : DONE_TIMEOUT, idle);
      if (!idle) violation("busy never fell");
      errors = violations - violations_before;
      unique case (c.ending)
        END_NORMAL: errors += check_results(c.base, c.base, results_end);
        END_STOP_RAW, END_STOP_LAST: errors += check_results(c.base, c.base, c.base);
        default:
        errors += check_results(c.base, c.base, page_end < results_end ? page_end : results_end);
      endcase
    end

    if (c.wide && dce_peak() < 64'sh1_0000_0000) begin
      $display("ERROR: the expected sums of this case stay within 32 bits");
      errors++;
    end

    if (errors == 0) begin
      passed++;
      $display("pass: %s", c.name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", c.name, errors);
    end
  endtask

  // A start of another pass type must leave the unit idle
  task automatic run_other_pass(input string name);
    int violations_before = violations;
    bit ok = 1'b1;

    writes.delete();
    ctl_drive <= '0;
    ctl_drive.start <= 1'b1;
    ctl_drive.pass <= CS ? PASS_A : PASS_B;
    ctl_drive.prm.log2_nr <= 4'd10;
    @(posedge clk);
    ctl_drive.start <= 1'b0;
    raw_stop <= 1'b1;
    @(posedge clk);
    raw_stop <= 1'b0;
    repeat (50) begin
      @(posedge clk);
      if (busy) ok = 1'b0;
    end
    if (ok && writes.size() == 0 && violations == violations_before) begin
      passed++;
      $display("pass: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s", name);
    end
  endtask

  task automatic set_slave(input int aw_pct, input int w_pct, input int latency);
    aw_ready_pct  = aw_pct;
    w_ready_pct   = w_pct;
    b_latency_max = latency;
  endtask

  initial begin
    ctl_drive = '0;
    raw_stop = 1'b0;
    raw.valid = 1'b0;
    raw.last = 1'b0;
    raw.eop = 1'b0;
    raw.data = '0;
    raw.data_odd = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_other_pass(
        CS ? "pass A start and a stop while idle" : "pass B start and a stop while idle");

    // Normal passes
    set_slave(60, 60, 150);
    add_case("random 256 x 256 with gaps", SCENE_RANDOM, 8, 256, 40'h01_0000_0000, 30);
    add_case("random 1024 x 256 across 4 KB", SCENE_RANDOM, 10, 256, 40'h02_0000_0FC0, 10);
    set_slave(100, 100, 1);
    add_case("random 256 x 1024 back to back", SCENE_RANDOM, 8, 1024, 40'h03_0000_0040, 0);
    set_slave(40, 30, 200);
    add_case("full scale 1024 x 1024", SCENE_CORNERS, 10, 1024, 40'h04_0000_0000, 5, .wide(1'b1));
    set_slave(70, 50, 60);
    add_case("tone 1024 x 256", SCENE_TONE, 10, 256, 40'hFF_FFFF_F000, 20);
    // Pass S1 needs the smallest segment of 256 pulses
    if (CS)
      add_case("16384 cells, 256 pulses, across 4 KB", SCENE_RANDOM, 14, 256, 40'h05_0000_0800, 0);
    else add_case("16384 cells, 8 pulses, across 4 KB", SCENE_RANDOM, 14, 8, 40'h05_0000_0800, 0);

    // Stops
    add_case("stop in mid-pass", SCENE_RANDOM, 10, 256, 40'h06_0000_0000, 10, END_STOP_RAW,
             100_000);
    add_case("clean job after a stop", SCENE_RANDOM, 8, 256, 40'h06_0000_0000, 10);
    add_case("stop 2 cycles after the last beat", SCENE_RANDOM, 8, 256, 40'h06_0000_1000, 0,
             END_STOP_LAST, 2);
    add_case("start in the first idle cycle", SCENE_TONE, 10, 256, 40'h06_0000_2000, 10);
    add_case("stop 4 cycles after the last beat", SCENE_CORNERS, 8, 256, 40'h06_0000_3000, 0,
             END_STOP_LAST, 4);
    add_case("start in the first idle cycle again", SCENE_RANDOM, 8, 256, 40'h06_0000_4000, 0);
    set_slave(60, 10, 100);
    add_case("stop after the first burst address", SCENE_RANDOM, 10, 256, 40'h07_0000_0FC0, 0,
             END_STOP_AW);
    add_case("stop with a burst address pending", SCENE_RANDOM, 10, 256, 40'h08_0000_0FC0, 0,
             END_STOP_PENDING);
    set_slave(60, 60, 150);
    add_case("clean job after a write stop", SCENE_RANDOM, 10, 256, 40'h09_0000_0FC0, 5);

    // Resets in mid-traffic, each followed by a start in the first cycle out of reset
    add_case("reset in mid-pass", SCENE_RANDOM, 10, 256, 40'h0A_0000_0000, 10, END_RESET_RAW,
             150_000);
    add_case("start right after reset", SCENE_TONE, 8, 256, 40'h0A_0000_1000, 10);
    set_slave(50, 20, 150);
    add_case("reset during the result writes", SCENE_RANDOM, 10, 256, 40'h0B_0000_0FC0, 0,
             END_RESET_WRITE);
    add_case("start right after a write reset", SCENE_CORNERS, 10, 256, 40'h0B_0000_0000, 10,
             .wide(1'b1));

    if ($test$plusargs("slow")) begin
      set_slave(60, 60, 150);
      add_case("random 16384 x 256", SCENE_RANDOM, 14, 256, 40'h0C_0000_0000, 5);
      add_case("random 1024 x 1024", SCENE_RANDOM, 10, 1024, 40'h0D_0000_0FC0, 20);
      add_case("full scale 16384 x 256", SCENE_CORNERS, 14, 256, 40'h0E_0000_0040, 0, .wide(1'b1));
    end

    foreach (cases[i]) run_case(cases[i], i + 1);

    $display("dce (%s build): %0d passed, %0d failed", CS ? "CS" : "RD", passed, failed);
    if (failed != 0) $fatal(1, "lip_dce unit test failed");
    $finish;
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME      ("dce"),
      .LABEL     (CS ? "dce (CS build)" : "dce (RD build)"),
      .LIMIT     (64'd18_000_000),
      .SLOW_SCALE(64)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
