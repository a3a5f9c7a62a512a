// Top-level testbench of Lippe-IFP

module tb_top #(
    parameter int Build = 0
);
  import tb_pkg::*;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // Register port
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic [ 15:0]       paddr;
  logic [ 31:0]       pwdata;
  logic [  3:0]       pstrb;
  logic [  2:0]       pprot;
  logic [ 31:0]       prdata;
  logic               pready;
  logic               pslverr;

  // Memory port
  logic [  3:0]       awid;
  logic [ 39:0]       awaddr;
  logic [  7:0]       awlen;
  logic [  2:0]       awsize;
  logic [  1:0]       awburst;
  logic               awlock;
  logic [  3:0]       awcache;
  logic [  2:0]       awprot;
  logic [  3:0]       awqos;
  logic               awvalid;
  logic               awready;
  logic [255:0]       wdata;
  logic [ 31:0]       wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;
  logic [  3:0]       bid;
  logic [  1:0]       bresp;
  logic               bvalid;
  logic               bready;
  logic [  3:0]       arid;
  logic [ 39:0]       araddr;
  logic [  7:0]       arlen;
  logic [  2:0]       arsize;
  logic [  1:0]       arburst;
  logic               arlock;
  logic [  3:0]       arcache;
  logic [  2:0]       arprot;
  logic [  3:0]       arqos;
  logic               arvalid;
  logic               arready;
  logic [  3:0]       rid;
  logic [255:0]       rdata;
  logic [  1:0]       rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;

  // Digitizers and interrupt
  logic [  1:0]       tvalid;
  logic [  1:0]       tready;
  logic [  1:0][31:0] tdata;
  logic [  1:0]       tlast;
  logic               irq;

  lip_top #(
      .BUILD(Build)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awqos(awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arqos(arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .s0_axis_tvalid(tvalid[0]),
      .s0_axis_tready(tready[0]),
      .s0_axis_tdata(tdata[0]),
      .s0_axis_tlast(tlast[0]),
      .s1_axis_tvalid(tvalid[1]),
      .s1_axis_tready(tready[1]),
      .s1_axis_tdata(tdata[1]),
      .s1_axis_tlast(tlast[1]),
      .irq(irq)
  );

  tb_apb apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_axi_mem mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .block_rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awcache(awcache),
      .awprot(awprot),
      .awqos(awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arlock(arlock),
      .arcache(arcache),
      .arprot(arprot),
      .arqos(arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  tb_digitizer digitizer0 (
      .clk(clk),
      .tvalid(tvalid[0]),
      .tdata(tdata[0]),
      .tlast(tlast[0]),
      .tready(tready[0])
  );

  tb_digitizer digitizer1 (
      .clk(clk),
      .tvalid(tvalid[1]),
      .tdata(tdata[1]),
      .tlast(tlast[1]),
      .tready(tready[1])
  );

  // Test control
  string test_name = "regs";
  int seed = 1;
  longint cycle;
  longint watchdog_limit = 2_000_000;
  real wall_start;
  int reset_violations;

  always @(posedge clk) cycle++;

  // Port monitor of the meeting-point tests: write bursts per ID and the
  // beats whose B has arrived, the last APB write access, and the cycle in
  // which each channel took the first beat of its latest packet
  longint monitor_cycle;
  int write_bursts[5][$];
  longint write_beats_done[5];
  longint apb_write_cycle;
  logic [15:0] apb_write_address;
  longint header_cycle[2];
  bit in_packet[2];

  // With port logging on, every beat taken on each stream and every APB
  // write access, and the first word and beat count of the latest packet
  bit port_logging;
  tb_beat_t beat_log[2][$];
  tb_apb_write_t apb_write_log[$];
  logic [31:0] packet_word[2];
  int packet_beats[2];

  always @(posedge clk) begin
    monitor_cycle++;
    if (!mem_rst_n) begin
      foreach (write_bursts[i]) write_bursts[i].delete();
    end else begin
      if (awvalid && awready && awid < 5) write_bursts[awid].push_back(int'(awlen) + 1);
      if (bvalid && bready && bid < 5 && write_bursts[bid].size() != 0)
        write_beats_done[bid] += longint'(write_bursts[bid].pop_front());
    end
    if (psel && penable && pready && pwrite) begin
      apb_write_cycle   = monitor_cycle;
      apb_write_address = paddr;
      if (port_logging) begin
        tb_apb_write_t write;
        write.cycle = monitor_cycle;
        write.address = paddr;
        write.data = pwdata;
        write.strobe = pstrb;
        apb_write_log.push_back(write);
      end
    end
    for (int channel = 0; channel < 2; channel++) begin
      if (tvalid[channel] && tready[channel]) begin
        if (!in_packet[channel]) begin
          header_cycle[channel] = monitor_cycle;
          packet_word[channel]  = tdata[channel];
          packet_beats[channel] = 0;
        end
        packet_beats[channel]++;
        in_packet[channel] = !tlast[channel];
        if (port_logging) begin
          tb_beat_t beat;
          beat.cycle = monitor_cycle;
          beat.data = tdata[channel];
          beat.last = tlast[channel];
          beat_log[channel].push_back(beat);
        end
      end
    end
  end

  // Memory map of the tests
  localparam longint RING0 = 40'h10_0000_0000;
  localparam longint STATUS0 = 40'h10_8000_0000;
  localparam longint RING1 = 40'h11_0000_0000;
  localparam longint STATUS1 = 40'h11_8000_0000;
  localparam longint TABLES = 40'h20_0000_0000;
  localparam longint WORK = 40'h30_0000_0000;
  localparam longint OUTPUT = 40'h40_0000_0000;

  // Firmware and tests live in a class, because Verilator inlines module
  // tasks into every caller and the tests would become one huge coroutine.
  class tb_bench;
    int passed;
    int failed;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL [%0d] %s", cycle, what);
      end
    endfunction

    function void check_equal(logic [63:0] seen, logic [63:0] expected, string what);
      check(seen === expected, $sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    endfunction

    `include "tb_firmware.svh"
    `include "tb_ingest_sb.svh"
    `include "test_regs.svh"
    `include "test_ingest.svh"
    `include "test_chain.svh"
    `include "test_queue.svh"
    `include "test_reset.svh"
    `include "test_rcmc.svh"
    `include "test_stats.svh"
    `include "test_corner.svh"
    `include "test_format.svh"
    `include "test_cs.svh"
    `include "test_regmap.svh"
    `include "test_enable.svh"
    `include "test_meet.svh"
    `include "test_jobq.svh"
    `include "test_soak.svh"
    `include "test_abort_queue.svh"
    `include "test_collect.svh"
    `include "test_faults.svh"
    `include "test_stop.svh"
    `include "test_cut.svh"
    `include "test_cut_random.svh"
  endclass

  tb_bench bench;

  task automatic finish();
    real seconds;
    seconds = tb_wall_seconds() - wall_start;
    bench.check(mem.violations == 0, $sformatf("%0d memory protocol violations", mem.violations));
    bench.check(reset_violations == 0, $sformatf("%0d outputs active in reset", reset_violations));
    $display("%s: %0d cycles in %.1f s, %.0f cycles/s, %0d AR, %0d AW, %0d reads in flight at most",
             test_name, cycle, seconds, seconds > 0 ? cycle / seconds : 0.0, mem.ar_count,
             mem.aw_count, mem.reads_in_flight_max);
    $display("%s: %0d passed, %0d failed", test_name, bench.passed, bench.failed);
    if (bench.failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // A hang fails the test
  always @(posedge clk) begin
    if (cycle == watchdog_limit) begin
      bench.check(0, $sformatf("watchdog expired after %0d cycles", cycle));
      finish();
    end
  end

  // No port is ready or valid once reset has been sampled
  logic rst_seen;
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen &&
        (pready || tready != 0 || awvalid || wvalid || arvalid || bready || rready)) begin
      reset_violations++;
      if (reset_violations <= 5)
        $display(
            "FAIL [%0d] port active in reset: pready %b tready %b valid %b%b%b ready %b%b",
            cycle,
            pready,
            tready,
            awvalid,
            wvalid,
            arvalid,
            bready,
            rready
        );
    end
  end

  initial begin
    bench = new();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($urandom(seed));
    wall_start = tb_wall_seconds();
    $display("%s: seed %0d", test_name, seed);

    case (test_name)
      "regs": bench.test_regs();
      "ingest": bench.test_ingest();
      "chain": bench.test_chain(0, 10, 0);
      "preload": bench.test_chain(1, 9, 1);
      "point2k": bench.test_point_rate(11, tb_bench::CollectPaced);
      "collect": bench.test_point_rate(10, tb_bench::CollectFull);
      "random2k": bench.test_chain(1, 11, 1);
      "edge": bench.test_rcmc_edge();
      "centroid-high": bench.test_centroid(2);
      "centroid-low": bench.test_centroid(3);
      "saturate": bench.test_shift_saturation();
      "queue": bench.test_queue();
      "reset": bench.test_reset();
      "stats": bench.test_stats();
      "sizes": bench.test_sizes(12);
      "large": bench.test_sizes(14);
      "read_error": bench.test_read_error();
      "abort_reads": bench.test_abort_reads();
      "power3x5": bench.test_power(1, 3, 5);
      "power8x8": bench.test_power(2, 8, 8);
      "power1x1": bench.test_power_wrap(1, 1);
      "power8x1": bench.test_power_wrap(8, 1);
      "power1x8": bench.test_power_wrap(1, 8);
      "update_pass": bench.test_update_pass();
      "cs_ingest": bench.test_cs_ingest();
      "cs_chain": bench.test_cs_chain(0, 10, 0);
      "cs_preload": bench.test_cs_chain(1, 9, 1, 1);
      "cs_point2k": bench.test_cs_acceptance(0, 11, tb_bench::CollectPaced);
      "cs_random2k": bench.test_cs_acceptance(1, 11, tb_bench::CollectOff);
      "cs_collect": bench.test_cs_acceptance(0, 10, tb_bench::CollectFull);
      "cs_abort": bench.test_cs_abort();
      "cs_mode": bench.test_cs_mode();
      "cs_update": bench.test_cs_update();
      "cs_write_error": bench.test_cs_write_error();
      "cs_reset": bench.test_cs_reset();
      "cs_disable": bench.test_cs_disable();
      "cs_abort_passes": bench.test_cs_abort_passes();
      "cs_queue": bench.test_cs_queue();
      "cs_submit_group": bench.test_cs_submit_group();
      "regmap": bench.test_regmap();
      "enable_edge": bench.test_enable_edge();
      "disable_pulse": bench.test_disable_pulse();
      "update_start": bench.test_update_start();
      "release_raw_end": bench.test_release_raw_end();
      "job_end": bench.test_job_end();
      "write_meet": bench.test_write_meet();
      "cs_regmap": bench.test_regmap();
      "cs_enable_edge": bench.test_enable_edge();
      "cs_update_start": bench.test_update_start();
      "cs_release_raw_end": bench.test_release_raw_end();
      "cs_job_end": bench.test_job_end();
      "nine_records", "cs_nine_records": bench.test_nine_records();
      "record_full", "cs_record_full": bench.test_record_full();
      "submit_empty", "cs_submit_empty": bench.test_submit_empty();
      "update_grant", "cs_update_grant": bench.test_update_grant();
      "abort_load", "cs_abort_load": bench.test_abort_load();
      "copy_wait", "cs_copy_wait": bench.test_copy_wait();
      "reset_copy", "cs_reset_copy": bench.test_reset_copy();
      "soak", "cs_soak": bench.test_soak();
      "abort_queue", "cs_abort_queue": bench.test_abort_queue();
      "pass_write_error", "cs_pass_write_error": bench.test_pass_write_error();
      "nonfinite", "cs_nonfinite": bench.test_nonfinite();
      "chain_generated": bench.test_chain_generated();
      "flagged_slots", "cs_flagged_slots": bench.test_flagged_slots();
      "abort_output": bench.test_abort_output();
      "quiesce_passes": bench.test_quiesce_passes();
      "pop_end": bench.test_pop_end();
      "stop_power", "cs_stop_power": bench.test_stop_power();
      "reset_counters", "cs_reset_counters": bench.test_reset_counters();
      "cut_geometry", "cs_cut_geometry": bench.test_cut_geometry();
      "enable_toggle", "cs_enable_toggle": bench.test_enable_toggle();
      "cut_random", "cs_cut_random": bench.test_cut_random();
      default: bench.check(0, $sformatf("unknown test %s", test_name));
    endcase
    finish();
  end

endmodule
