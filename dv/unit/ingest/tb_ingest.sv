// Unit testbench of lip_ingest: both channels against AXI write slaves with
// random backpressure, checked against the model in tb_ingest_model_pkg
`include "dv/unit/common/tb_watchdog.svh"

module tb_ingest #(
    parameter int BUILD = BUILD_RD
);
  import lip_pkg::*;
  import tb_ingest_model_pkg::*;

  localparam bit CS = BUILD == BUILD_CS;

  // Random cut rounds of the default run, and the cycle budget of one more
  localparam int CUT_ROUNDS = 16;
  localparam longint ROUND_CYCLES = 10_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed;
  int   failed;
  int   batches = 8;
  int   cut_rounds = CUT_ROUNDS;

  always #1.5 clk = !clk;

  lip_axis_if axis0 ();
  lip_axis_if axis1 ();
  lip_wr_if wr0 ();
  lip_wr_if wr1 ();
  lip_ingest_if ctl ();

  lip_ingest #(
      .BUILD (BUILD),
      .LOG2_N(12)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .axis0(axis0),
      .axis1(axis1),
      .wr0  (wr0),
      .wr1  (wr1),
      .ctl  (ctl)
  );

  tb_digitizer u_dig0 (
      .clk(clk),
      .rst_n(rst_n),
      .enable(ctl.cfg[0].enable),
      .axis(axis0)
  );

  tb_digitizer u_dig1 (
      .clk(clk),
      .rst_n(rst_n),
      .enable(ctl.cfg[1].enable),
      .axis(axis1)
  );

  tb_axi_wr_mem u_mem0 (
      .clk(clk),
      .rst_n(rst_n),
      .wr(wr0)
  );

  tb_axi_wr_mem u_mem1 (
      .clk(clk),
      .rst_n(rst_n),
      .wr(wr1)
  );

  tb_ingest_order #(
      .CS(CS)
  ) u_order0 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(ctl.cfg[0]),
      .wr(wr0),
      .last_count(ctl.stat[0].last_count),
      .last_valid(ctl.stat[0].last_valid)
  );

  tb_ingest_order #(
      .CS(CS)
  ) u_order1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(ctl.cfg[1]),
      .wr(wr1),
      .last_count(ctl.stat[1].last_count),
      .last_valid(ctl.stat[1].last_valid)
  );

  // The first cycle after reset takes a beat
  logic rst_q;
  always @(posedge clk) begin
    rst_q <= rst_n;
    if (rst_n && !rst_q && !(axis0.tready && axis1.tready)) begin
      $display("ERROR tready low in the first cycle after reset");
      failed++;
    end
  end

  // Helpers by channel
  function automatic ingest_model model_of(int ch);
    return (ch == 0) ? u_dig0.model : u_dig1.model;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR %0t %s", $time, what);
    end
  endtask

  task automatic configure(input int ch, input int log2_nr, input int log2_slots,
                           input addr_t ring_base, input addr_t status_base,
                           input bit [31:0] gap_limit, input bit [31:0] dup_window);
    ingest_model model = model_of(ch);
    ctl.cfg[ch].log2_nr <= log2n_t'(log2_nr);
    ctl.cfg[ch].log2_slots <= 5'(log2_slots);
    ctl.cfg[ch].ring_base <= ring_base;
    ctl.cfg[ch].status_base <= status_base;
    ctl.cfg[ch].gap_limit <= gap_limit;
    ctl.cfg[ch].dup_window <= dup_window;
    model.cs = CS;
    model.log2_nr = log2_nr;
    model.log2_slots = log2_slots;
    model.ring_base = ring_base;
    model.status_base = status_base;
    model.gap_limit = gap_limit;
    model.dup_window = dup_window;
    set_windows(ch, model, 1'b0);
  endtask

  // Ring and status areas of a model's geometry, in place of the channel's
  // areas or next to them
  task automatic set_windows(input int ch, input ingest_model model, input bit keep);
    addr_t ring_end = model.ring_base + (addr_t'(4) << (model.log2_nr + model.log2_slots));
    addr_t status_end = model.status_base + (addr_t'(8) << model.log2_slots);
    if (ch == 0) begin
      if (!keep) u_mem0.window_lo.delete();
      if (!keep) u_mem0.window_hi.delete();
      u_mem0.window_lo.push_back(model.ring_base);
      u_mem0.window_hi.push_back(ring_end);
      u_mem0.window_lo.push_back(model.status_base);
      u_mem0.window_hi.push_back(status_end);
    end else begin
      if (!keep) u_mem1.window_lo.delete();
      if (!keep) u_mem1.window_hi.delete();
      u_mem1.window_lo.push_back(model.ring_base);
      u_mem1.window_hi.push_back(ring_end);
      u_mem1.window_lo.push_back(model.status_base);
      u_mem1.window_hi.push_back(status_end);
    end
  endtask

  task automatic set_enable(input int ch, input bit value);
    repeat (4) @(posedge clk);
    ctl.cfg[ch].enable <= value;
    repeat (4) @(posedge clk);
  endtask

  task automatic set_release(input int ch, input bit [31:0] value);
    ingest_model model = model_of(ch);
    ctl.release_pt[ch] <= value;
    model.release_pt = value;
    repeat (3) @(posedge clk);
  endtask

  function automatic int outstanding(int ch);
    return (ch == 0) ? u_mem0.outstanding() : u_mem1.outstanding();
  endfunction

  // Wait until the channel has finished everything the model expects
  task automatic wait_idle(input int ch);
    ingest_model model = model_of(ch);
    int quiet = 0;
    int waited = 0;
    while (quiet < 64 && waited < 400000) begin
      @(posedge clk);
      waited++;
      if (outstanding(
              ch
          ) == 0 && ctl.stat[ch].last_valid == model.last_valid &&
              ctl.stat[ch].last_count == model.last_count) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    check(quiet >= 64, $sformatf(
          "channel %0d did not finish (last %h, expected %h)",
          ch,
          ctl.stat[ch].last_count,
          model.last_count
          ));
  endtask

  // Wait until the channel has finished every pulse the model has finished
  task automatic wait_caught_up(input int ch);
    ingest_model model = model_of(ch);
    int waited = 0;
    while (!(ctl.stat[ch].last_valid == model.last_valid
             && ctl.stat[ch].last_count == model.last_count) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 100000, $sformatf("channel %0d finished count %h", ch, model.last_count));
  endtask

  function automatic bit [31:0] mem_word(int ch, addr_t addr);
    bit [31:0] word;
    for (int i = 0; i < 4; i++) begin
      if (ch == 0) word[8*i+:8] = u_mem0.mem.exists(addr + i) ? u_mem0.mem[addr+i] : 8'hxx;
      else word[8*i+:8] = u_mem1.mem.exists(addr + i) ? u_mem1.mem[addr+i] : 8'hxx;
    end
    return word;
  endfunction

  // Every slot the model knows, sample by sample, and its status words
  task automatic check_memory(input int ch, input string phase, input ingest_model model);
    addr_t ring_base = model.ring_base;
    addr_t status_base = model.status_base;
    int slot_errors = 0;
    int slots_checked = 0;
    foreach (model.status_known[slot]) begin
      addr_t status_addr = status_base + addr_t'(slot) * 8;
      if (!model.status_known[slot]) continue;
      if (mem_word(
              ch, status_addr
          ) !== model.status_count[slot] || mem_word(
              ch, status_addr + 4
          ) !== 32'(model.status_flags[slot])) begin
        slot_errors++;
        $display("ERROR %s ch%0d slot %0d status %h %h, expected %h %h", phase, ch, slot, mem_word(
                 ch, status_addr), mem_word(ch, status_addr + 4), model.status_count[slot],
                 model.status_flags[slot]);
      end
    end
    foreach (model.data_known[slot]) begin
      if (!model.data_known[slot]) continue;
      slots_checked++;
      for (int i = 0; i < model.n_r(); i++) begin
        addr_t addr = ring_base + addr_t'(model.sample_offset(slot, i));
        if (mem_word(ch, addr) !== model.data[slot][i]) begin
          slot_errors++;
          $display("ERROR %s ch%0d slot %0d sample %0d is %h, expected %h", phase, ch, slot, i,
                   mem_word(ch, addr), model.data[slot][i]);
          break;
        end
      end
    end
    check(slot_errors == 0 && slots_checked > 0, $sformatf(
          "%s ch%0d ring contents (%0d slots)", phase, ch, slots_checked));
  endtask

  // Every settle runs in one server process, so its checks are built once
  mailbox #(int) settle_requests = new();
  bit settle_done[2];
  string settle_phase[2];

  task automatic settle(input int ch, input string phase);
    settle_phase[ch] = phase;
    settle_done[ch]  = 0;
    settle_requests.put(ch);
    wait (settle_done[ch]);
  endtask

  initial begin
    int ch;
    forever begin
      settle_requests.get(ch);
      wait_idle(ch);
      failed += model_of(ch).compare(ctl.stat[ch], $sformatf("%s ch%0d", settle_phase[ch], ch));
      passed++;
      check_memory(ch, settle_phase[ch], model_of(ch));
      settle_done[ch] = 1;
    end
  end

  task automatic send(input int ch, input bit [31:0] count, input int samples);
    if (ch == 0) u_dig0.send_pulse(count, samples);
    else u_dig1.send_pulse(count, samples);
  endtask

  // Pending-job entries: slot ch * 4 + k belongs to channel ch in this test
  task automatic set_pending(input int ch, input int k, input bit [31:0] count);
    ctl.pend_last[ch*4+k] <= count;
    ctl.pend_channel[ch*4+k] <= 1'(ch);
    ctl.pend_valid[ch*4+k] <= 1'b1;
    model_of(ch).set_pending(ch * 4 + k, count);
    repeat (3) @(posedge clk);
  endtask

  task automatic clear_pending(input int ch);
    for (int k = 0; k < 4; k++) ctl.pend_valid[ch*4+k] <= 1'b0;
    model_of(ch).clear_pending();
    repeat (3) @(posedge clk);
  endtask

  // A segment whose first count is 2 mod 4 (as P0 = 5,942): its last two
  // pulses are lanes 0 and 1 of a group, written early while the job is
  // pending, and lanes 2 and 3 follow in a second write of the same blocks.
  // An entry of the other channel for one of our counts must not act. It
  // takes our own entry 3, because the other channel runs its random mix on
  // its entries 2 and 3 meanwhile.
  task automatic run_pending(input int ch, inout bit [31:0] c);
    ingest_model model = model_of(ch);
    int n_r = model.n_r();
    c = {c[31:2], 2'b10} + 32'd4;
    set_release(ch, c);
    ctl.pend_last[ch*4+3] <= c + 32'd3;
    ctl.pend_channel[ch*4+3] <= 1'(1 - ch);
    ctl.pend_valid[ch*4+3] <= 1'b1;
    for (int k = 0; k < 4; k++) send(ch, c + 32'(k), n_r);
    settle(ch, "pending, other channel's job");
    send(ch, c + 32'd4, n_r);
    send(ch, c + 32'd5, n_r);
    settle(ch, "pending, before the last pulses");
    set_pending(ch, 0, c + 32'd7);
    send(ch, c + 32'd6, n_r);
    send(ch, c + 32'd7, n_r - 3);
    settle(ch, "pending, last pulse sent before the job");
    send(ch, c + 32'd8, n_r);
    send(ch, c + 32'd9, n_r);
    settle(ch, "pending, rest of the group");
    send(ch, c + 32'd10, n_r);
    set_pending(ch, 1, c + 32'd10);
    settle(ch, "pending, job after its last pulse");
    send(ch, c + 32'd11, n_r);
    settle(ch, "pending, lane after an early write");
    clear_pending(ch);
    c += 32'd12;
  endtask

  // The same scenario on each channel, with its own sizes and counts
  task automatic run_channel(input int ch, input bit [31:0] start);
    ingest_model model = model_of(ch);
    int n_r = model.n_r();
    int slots = 1 << model.log2_slots;
    bit [31:0] gap_limit = model.gap_limit;
    bit [31:0] c = start;

    // In-order pulses over two laps of the ring
    set_release(ch, c);
    for (int lap = 0; lap < 2; lap++) begin
      for (int k = 0; k < slots; k++) send(ch, c++, n_r);
      settle(ch, "in order");
      set_release(ch, c);
    end

    // Gaps of one, two and the limit less one
    send(ch, c, n_r);
    c += 2;
    send(ch, c, n_r);
    c += 3;
    send(ch, c, n_r);
    c += gap_limit;
    send(ch, c, n_r);
    c++;
    settle(ch, "gaps");
    set_release(ch, c);

    // Gap longer than the limit
    c += gap_limit + 1;
    set_release(ch, c);
    send(ch, c++, n_r);
    send(ch, c++, n_r);
    settle(ch, "long gap");

    // Repeated counts and a count far behind
    send(ch, c, n_r);
    send(ch, c, n_r);
    send(ch, c - 3, n_r);
    send(ch, c + 1, n_r);
    c += 2;
    send(ch, c - 5000, n_r);
    send(ch, c - 4999, n_r);
    c = c - 4998;
    settle(ch, "duplicates and resync");
    set_release(ch, c);

    // Short and long pulses
    send(ch, c++, 0);
    send(ch, c++, 1);
    send(ch, c++, 7);
    send(ch, c++, 9);
    send(ch, c++, n_r - 1);
    send(ch, c++, n_r + 1);
    send(ch, c++, n_r + 21);
    send(ch, c++, n_r);
    settle(ch, "short and long");
    set_release(ch, c);

    // An empty pulse that repeats the last count
    send(ch, c - 1, 0);
    settle(ch, "empty duplicate");

    // CS: groups written early for the last pulse of a pending job
    if (CS) run_pending(ch, c);

    // Ring overflow, then a gap whose fills overflow too
    for (int k = 0; k < slots + 3; k++) send(ch, c++, n_r);
    send(ch, c++, 0);
    c += 2;
    send(ch, c++, n_r);
    settle(ch, "overflow");
    set_release(ch, c);
    for (int k = 0; k < 4; k++) send(ch, c++, n_r);
    settle(ch, "after overflow");

    // Error responses on one slot's samples and another slot's status words
    model.error_slot[int'((c+2)%slots)]   = 1;
    model.error_status[int'((c+5)%slots)] = 1;
    begin
      addr_t error_sample;
      addr_t error_status;
      error_sample = ctl.cfg[ch].ring_base +
          addr_t'(model.sample_offset(int'((c + 2) % slots), n_r / 2));
      error_status = ctl.cfg[ch].status_base + addr_t'(((c + 5) % slots) * 8);
      if (ch == 0) begin
        u_mem0.error_byte[error_sample] = 1;
        u_mem0.error_byte[error_status] = 1;
      end else begin
        u_mem1.error_byte[error_sample] = 1;
        u_mem1.error_byte[error_status] = 1;
      end
    end
    set_release(ch, c);
    for (int k = 0; k < slots; k++) send(ch, c++, n_r);
    settle(ch, "write errors");
    if (ch == 0) begin
      u_dig0.model.error_slot.delete();
      u_dig0.model.error_status.delete();
      u_mem0.error_byte.delete();
    end else begin
      u_dig1.model.error_slot.delete();
      u_dig1.model.error_status.delete();
      u_mem1.error_byte.delete();
    end
    set_release(ch, c);

    // Disable in the middle of a pulse (after an even cell), beats while
    // disabled, enable mid-pulse
    if (ch == 0) u_dig0.send_partial(c++, n_r / 2 + 1);
    else u_dig1.send_partial(c++, n_r / 2 + 1);
    set_enable(ch, 1'b0);
    if (ch == 0) u_dig0.send_samples(n_r / 4, 1'b1);
    else u_dig1.send_samples(n_r / 4, 1'b1);
    if (ch == 0) u_dig0.send_partial(c, 10);
    else u_dig1.send_partial(c, 10);
    set_enable(ch, 1'b1);
    if (ch == 0) u_dig0.send_samples(30, 1'b1);
    else u_dig1.send_samples(30, 1'b1);
    c += 100;
    set_release(ch, c);
    for (int k = 0; k < 4; k++) send(ch, c++, n_r);
    settle(ch, "enable");

    // Disable while waiting for a header, beats while disabled, then enable
    // with the last beat of a pulse first
    set_enable(ch, 1'b0);
    if (ch == 0) u_dig0.send_samples(n_r / 4, 1'b1);
    else u_dig1.send_samples(n_r / 4, 1'b1);
    set_enable(ch, 1'b1);
    if (ch == 0) u_dig0.send_samples(1, 1'b1);
    else u_dig1.send_samples(1, 1'b1);
    c += 100;
    set_release(ch, c);
    for (int k = 0; k < 4; k++) send(ch, c++, n_r);
    settle(ch, "disable between pulses");

    // Random mix in batches of about a ring, each settled and checked
    for (int batch = 0; batch < batches; batch++) begin
      bit [31:0] job_last[2];
      bit job_valid[2] = '{0, 0};
      set_release(ch, c);
      for (int k = 0; k < slots; k++) begin
        case ($urandom_range(
            9
        ))
          0: c += $urandom_range(gap_limit + 1, 1);
          1: send(ch, c - $urandom_range(3, 1), n_r);
          2: send(ch, c++, $urandom_range(n_r - 1));
          3: send(ch, c++, n_r + $urandom_range(40, 1));
          4, 5: begin
            // A job whose last pulse is two or three counts ahead, not in lane 3.
            // The job it replaces leaves only once its last pulse is finished.
            bit [31:0] last = c + 32'd2;
            if (last[1:0] == 2'd3) last++;
            if (CS && job_valid[k%2] && $signed(c - job_last[k%2]) > 0) wait_caught_up(ch);
            if (CS) set_pending(ch, 2 + k % 2, last);
            job_valid[k%2] = 1;
            job_last[k%2] = last;
            send(ch, c++, n_r);
          end
          default: send(ch, c++, n_r);
        endcase
      end
      send(ch, c++, n_r);
      settle(ch, "random mix");
      if (CS) clear_pending(ch);
    end

    // Counts across the 32-bit wrap, with a gap over it
    c = 32'hFFFF_FFFA;
    set_release(ch, c);
    send(ch, c++, n_r);
    send(ch, c++, n_r);
    c += 5;
    for (int k = 0; k < 4; k++) send(ch, c++, n_r);
    settle(ch, "count wrap");
    set_release(ch, c);
  endtask

  // New ring geometry written while the channel is disabled. The model's ring
  // so far goes to old, and the old areas stay open to writes until
  // finish_geometry has checked them.
  task automatic change_geometry(input int ch, input int log2_nr, input int log2_slots,
                                 input addr_t ring_base, input addr_t status_base,
                                 output ingest_model old);
    ingest_model model = model_of(ch);
    old = new model;
    if (ch == 0) u_order0.previous = ctl.cfg[0];
    else u_order1.previous = ctl.cfg[1];
    if (ch == 0) u_order0.previous_valid = 1'b1;
    else u_order1.previous_valid = 1'b1;
    ctl.cfg[ch].log2_nr <= log2n_t'(log2_nr);
    ctl.cfg[ch].log2_slots <= 5'(log2_slots);
    ctl.cfg[ch].ring_base <= ring_base;
    ctl.cfg[ch].status_base <= status_base;
    model.start_ring(log2_nr, log2_slots, ring_base, status_base);
    set_windows(ch, model, 1'b1);
  endtask

  task automatic finish_geometry(input int ch, input ingest_model old, input string phase);
    check_memory(ch, phase, old);
    set_windows(ch, model_of(ch), 1'b0);
    if (ch == 0) u_order0.previous_valid = 1'b0;
    else u_order1.previous_valid = 1'b0;
  endtask

  // Cut a pulse after the given samples, disable, and write a new geometry
  // while the cut pulse is still being finished. With slow set, the W channel
  // slows down once the cut has been taken, so the cut pulse is finished long
  // after the next enable.
  task automatic cut_and_change(input int ch, input bit [31:0] count, input int samples,
                                input int log2_nr, input int log2_slots, input addr_t ring_base,
                                input addr_t status_base, input bit slow, output ingest_model old);
    if (ch == 0) u_dig0.send_partial(count, samples);
    else u_dig1.send_partial(count, samples);
    set_enable(ch, 1'b0);
    if (slow && ch == 0) u_mem0.w_ready_pct = 10;
    if (slow && ch == 1) u_mem1.w_ready_pct = 10;
    change_geometry(ch, log2_nr, log2_slots, ring_base, status_base, old);
    check(!(ctl.stat[ch].last_valid && ctl.stat[ch].last_count == count), $sformatf(
          "ch%0d geometry written while count %h is still being finished", ch, count));
  endtask

  // Enable, end the packet in progress and send pulses of the new geometry.
  // With busy set, the cut pulse must still be being finished at the enable.
  task automatic resume(input int ch, inout bit [31:0] c, input int pulses, input bit busy);
    set_enable(ch, 1'b1);
    if (busy) begin
      check(!(ctl.stat[ch].last_valid && ctl.stat[ch].last_count == c - 32'd1), $sformatf(
            "ch%0d enabled while count %h is still being finished", ch, c - 32'd1));
    end
    if (ch == 0) u_dig0.send_samples(1, 1'b1);
    else u_dig1.send_samples(1, 1'b1);
    set_release(ch, c);
    for (int k = 0; k < pulses; k++) send(ch, c++, model_of(ch).n_r());
  endtask

  // Ring geometry changes while a cut pulse is still being padded. The cut
  // pulse keeps the geometry of its header, in its slot, its status word and
  // (CS) its group write, and the pulses after the next enable take the new
  // one.
  task automatic run_geometry(input int ch);
    ingest_model model = model_of(ch);
    ingest_model old;
    int log2_nr = model.log2_nr;
    int log2_slots = model.log2_slots;
    addr_t ring_base = model.ring_base;
    addr_t status_base = model.status_base;
    addr_t ring_moved = ring_base + 40'h40_0000_0000;
    addr_t status_moved = status_base + 40'h40_0000_0000;
    bit [31:0] c = {model.expect_count[31:2], 2'b00} + 32'd8;

    // Fill the ring so every slot has known contents
    set_release(ch, c);
    for (int k = 0; k < (1 << log2_slots); k++) send(ch, c++, model.n_r());
    settle(ch, "geometry, full ring");

    // Another N_r at the same bases (shorter on channel 1, longer on channel
    // 0), written once the cut pulse is padding. The cut pulse is in lane 0 of
    // its group, behind a gap.
    c = {c[31:2], 2'b00} + 32'd4;
    set_release(ch, c - 32'd4);
    cut_and_change(ch, c++, model.n_r() / 8 - 2, (log2_nr == 8) ? 10 : 8, log2_slots, ring_base,
                   status_base, 1'b0, old);
    wait_idle(ch);
    finish_geometry(ch, old, "geometry, cut pulse before a new N_r");
    resume(ch, c, (1 << log2_slots) + 1, 1'b0);
    settle(ch, "geometry, new N_r");

    // New ring and status bases, same N_r, cut in lane 2 after an even cell
    c = {c[31:2], 2'b10} + 32'd4;
    set_release(ch, c - 32'd2);
    send(ch, c - 32'd2, model.n_r());
    send(ch, c - 32'd1, model.n_r());
    cut_and_change(ch, c++, model.n_r() / 2 - 14, model.log2_nr, log2_slots, ring_moved,
                   status_moved, 1'b0, old);
    wait_idle(ch);
    finish_geometry(ch, old, "geometry, cut pulse before new bases");
    resume(ch, c, 6, 1'b0);
    settle(ch, "geometry, new bases");

    // Longer N_r, fewer slots and the first bases, enabled again while the
    // cut pulse (lane 1) is still finished against a slow W channel. The next
    // pulses follow at once, and in the CS build the first of them takes lane
    // 2 of the same group.
    c = {c[31:2], 2'b00} + 32'd4;
    set_release(ch, c);
    send(ch, c++, model.n_r());
    wait_idle(ch);
    cut_and_change(ch, c++, model.n_r() / 4 + 3, model.log2_nr + 1, log2_slots - 1, ring_base,
                   status_base, 1'b1, old);
    resume(ch, c, 5, 1'b1);
    send(ch, c++, model.n_r() / 2);
    send(ch, c++, model.n_r() + 5);
    if (ch == 0) u_mem0.w_ready_pct = 70;
    else u_mem1.w_ready_pct = 70;
    settle(ch, "geometry, longer N_r after a quick enable");
    finish_geometry(ch, old, "geometry, cut pulse before a longer N_r");

    // Cut after an odd number of samples while a slow drain of the group
    // before holds back the cut pulse's writes (CS), so the last even cell
    // waits at the cut. A gap closes the group before, in lanes 2 and 3.
    c = {c[31:2], 2'b00} + 32'd4;
    set_release(ch, c);
    send(ch, c++, model.n_r());
    send(ch, c++, model.n_r());
    if (ch == 0) u_mem0.w_ready_pct = 10;
    else u_mem1.w_ready_pct = 10;
    c += 3;
    if (ch == 0) u_dig0.send_partial(c++, model.n_r() / 4 + 3);
    else u_dig1.send_partial(c++, model.n_r() / 4 + 3);
    set_enable(ch, 1'b0);
    wait_idle(ch);
    if (ch == 0) u_mem0.w_ready_pct = 70;
    else u_mem1.w_ready_pct = 70;
    resume(ch, c, 4, 1'b0);
    settle(ch, "cut behind a slow drain");
  endtask

  // Beats per cycle of one channel sending pulses back to back
  task automatic send_timed(input int ch, input int pulses, input string what);
    ingest_model model = model_of(ch);
    bit [31:0] c = model.expect_count;
    longint start_cycle = u_mem0.cycle;
    longint beats = longint'(pulses) * (model.n_r() + 1);
    longint cycles;
    for (int k = 0; k < pulses; k++) send(ch, c++, model.n_r());
    cycles = u_mem0.cycle - start_cycle;
    $display("rate, %s: channel %0d took %0d beats in %0d cycles", what, ch, beats, cycles);
    check(beats * 100 >= cycles * 99, $sformatf(
          "channel %0d takes at least 0.99 beats per cycle, %s", ch, what));
  endtask

  // Both channels at one sample per cycle with no stalls on either side
  task automatic run_rate(input int pulses);
    u_dig0.stall_pct = 0;
    u_dig1.stall_pct = 0;
    u_mem0.aw_ready_pct = 100;
    u_mem0.w_ready_pct = 100;
    u_mem1.aw_ready_pct = 100;
    u_mem1.w_ready_pct = 100;
    set_release(0, u_dig0.model.expect_count);
    set_release(1, u_dig1.model.expect_count);
    fork
      send_timed(0, pulses, "no stalls");
      send_timed(1, pulses, "no stalls");
    join
    settle(0, "rate");
    settle(1, "rate");
    u_mem0.w_ready_pct  = 40;
    u_mem1.w_ready_pct  = 40;
    u_mem0.aw_ready_pct = 60;
    u_mem1.aw_ready_pct = 60;
    fork
      send_timed(0, pulses, "W ready 40 %, AW ready 60 %");
      send_timed(1, pulses, "W ready 40 %, AW ready 60 %");
    join
    settle(0, "rate with W backpressure");
    settle(1, "rate with W backpressure");
    u_dig0.stall_pct = 20;
    u_dig1.stall_pct = 20;
    u_mem0.aw_ready_pct = 70;
    u_mem0.w_ready_pct = 70;
    u_mem1.aw_ready_pct = 70;
    u_mem1.w_ready_pct = 70;
  endtask

  // Waits until channel 1 has taken at least beats beats and holds a beat
  // with tready low for two cycles, and returns at a rising edge
  task automatic wait_stall(input longint beats, output bit found);
    int stalled = 0;
    found = 0;
    for (int waited = 0; waited < 20000 && !found; waited++) begin
      @(negedge clk);
      if (u_dig1.beats_taken >= beats && axis1.tvalid && !axis1.tready) stalled++;
      else stalled = 0;
      found = stalled >= 2;
    end
    @(posedge clk);
  endtask

  // Channel 1 sends pulses of the given lengths back to back. Once it has
  // taken the first pulse and before_stall beats of the rest and its input
  // stalls, ENABLE goes low for each of lows cycles, high for a cycle between
  // them. No beat may be taken in that window, so every change meets the
  // stalled pipeline. Options hold the W channel to make the stall long, or
  // reset the block inside it. Pulses skip counts after the window.
  task automatic cut_in_stall(input string what, input int lengths[$], input int before_stall,
                              input int lows[$], input bit hold_w, input bit reset_in_stall,
                              input int skip);
    ingest_model model = u_dig1.model;
    bit [31:0] c = model.expect_count;
    longint start;
    set_release(1, c);
    u_dig1.stall_pct = 0;
    if (hold_w) begin
      u_mem1.aw_ready_pct = 0;
      u_mem1.w_ready_pct  = 0;
    end
    start = u_dig1.beats_taken;
    fork
      foreach (lengths[i]) send(1, c + 32'(i), lengths[i]);
      begin
        bit found;
        longint window_start;
        wait_stall(start + longint'(lengths[0] + 1 + before_stall), found);
        check(found, $sformatf("%s: input of channel 1 stalled", what));
        $display("%s: stalled after %0d beats", what, u_dig1.beats_taken - start);
        window_start = u_dig1.beats_taken;
        foreach (lows[i]) begin
          ctl.cfg[1].enable <= 1'b0;
          repeat (lows[i]) @(posedge clk);
          ctl.cfg[1].enable <= 1'b1;
          @(posedge clk);
        end
        @(posedge clk);
        check(u_dig1.beats_taken == window_start, $sformatf(
              "%s: no beat taken while ENABLE changed", what));
        if (reset_in_stall) begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          u_dig0.model.reset();
          u_dig1.model.reset();
          rst_n <= 1'b1;
        end
        if (hold_w) begin
          repeat (200) @(posedge clk);
          u_mem1.aw_ready_pct = 70;
          u_mem1.w_ready_pct  = 70;
        end
      end
    join
    u_dig1.stall_pct = 20;
    c += 32'(lengths.size() + skip);
    set_release(1, c);
    for (int k = 0; k < 3; k++) send(1, c++, model.n_r());
    settle(1, what);
  endtask

  // ENABLE low for two cycles at each offset from the start of three short
  // pulses, so the fall meets every header, sample and tlast among them
  task automatic cut_sweep(input int offsets);
    ingest_model model = u_dig1.model;
    u_dig1.stall_pct = 0;
    for (int offset = 0; offset < offsets; offset++) begin
      bit [31:0] c = model.expect_count;
      set_release(1, c);
      fork
        begin
          send(1, c, 2);
          send(1, c + 32'd1, 3);
          send(1, c + 32'd2, 1);
        end
        begin
          repeat (offset) @(posedge clk);
          ctl.cfg[1].enable <= 1'b0;
          repeat (2) @(posedge clk);
          ctl.cfg[1].enable <= 1'b1;
        end
      join
      c += 32'd3;
      send(1, c++, model.n_r());
      send(1, c++, model.n_r());
      settle(1, $sformatf("ENABLE low at offset %0d", offset));
    end
    u_dig1.stall_pct = 20;
  endtask

  // ENABLE changes meeting a stalled input on channel 1, with LOG2_NR 8. A
  // 4-sample pulse is padded while the next one is open.
  task automatic run_enable_cuts();
    int n_r;
    set_enable(1, 1'b0);
    configure(1, 8, 3, 40'hA5_0000_0840, 40'hA5_1000_0FC0, 64, 4);
    u_dig1.model.status_known.delete();
    u_dig1.model.data_known.delete();
    set_enable(1, 1'b1);
    n_r = u_dig1.model.n_r();
    u_dig1.send_samples(1, 1'b1);
    u_dig1.model.expect_count = 32'd10;
    if (!CS) begin
      cut_in_stall("ENABLE 0 and 1 while padding", '{4, 303}, 1, '{2}, 1'b0, 1'b0, 0);
      cut_in_stall("cut, then a count that skips", '{4, 303}, 1, '{2}, 1'b0, 1'b0, 9);
      cut_in_stall("three falls in one stall", '{4, 303}, 1, '{2, 1, 3}, 1'b0, 1'b0, 0);
      cut_in_stall("fall with no pulse open", '{4, 3, n_r}, 4, '{2}, 1'b0, 1'b0, 0);
      cut_in_stall("fall behind a header in the skid", '{4, 0, 0, n_r}, 3, '{2}, 1'b0, 1'b0, 0);
    end
    cut_in_stall("fall in a long W stall", '{4, n_r, n_r, n_r, n_r, 2 * n_r + 300}, 1, '{2}, 1'b1,
                 1'b0, 0);
    cut_in_stall("falls in a long W stall", '{4, n_r, n_r, n_r, n_r, 2 * n_r + 300}, 1, '{1, 2},
                 1'b1, 1'b0, 3);
    cut_sweep(24);
    if (!CS) cut_in_stall("reset with a cut pending", '{4, 303}, 1, '{2}, 1'b0, 1'b1, 0);
  endtask

  // Header loads into stage 1 of channel 1, to tell a header taken from the
  // input from one that has left the skid
  longint header_loads1;
  always @(posedge clk) if (u_dut.u_chan1.u_hdr.load_header) header_loads1++;

  // Channel 1 sends pulses of the given lengths back to back from lane 0 of a
  // group, and its input stalls with waiting headers taken but not yet
  // loaded. ENABLE falls, the new geometry is written and ENABLE rises again,
  // all inside the stall. The pulses taken before the fall keep the old
  // geometry, so the last of them is cut in its slot of the old ring and
  // status area, and the pulses after the enable take the new one.
  task automatic geometry_in_stall(input string what, input int lengths[$], input int before_stall,
                                   input int waiting, input bit hold_w, input int log2_nr,
                                   input int log2_slots, input addr_t ring_base,
                                   input addr_t status_base);
    ingest_model model = u_dig1.model;
    ingest_model old;
    bit [31:0] c = {model.expect_count[31:2], 2'b00} + 32'd4;
    longint start = u_dig1.beats_taken;
    longint headers_start = u_dig1.headers_taken;
    longint loads_start = header_loads1;
    set_release(1, c);
    u_dig1.stall_pct = 0;
    if (hold_w) begin
      u_mem1.aw_ready_pct = 0;
      u_mem1.w_ready_pct  = 0;
    end
    fork
      foreach (lengths[i]) send(1, c + 32'(i), lengths[i]);
      begin
        bit found;
        longint window_start;
        longint loads;
        wait_stall(start + longint'(lengths[0] + 1 + before_stall), found);
        check(found, $sformatf("%s: input of channel 1 stalled", what));
        window_start = u_dig1.beats_taken;
        loads = header_loads1;
        $display("%s: stalled after %0d beats, %0d headers taken, %0d loaded", what,
                 window_start - start, u_dig1.headers_taken - headers_start, loads - loads_start);
        check(u_dig1.headers_taken - headers_start == loads - loads_start + waiting, $sformatf(
              "%s: %0d taken headers wait in the input", what, waiting));

        // Disable, new geometry, enable
        ctl.cfg[1].enable <= 1'b0;
        repeat (3) @(posedge clk);
        change_geometry(1, log2_nr, log2_slots, ring_base, status_base, old);
        repeat (3) @(posedge clk);
        ctl.cfg[1].enable <= 1'b1;
        repeat (3) @(posedge clk);
        check(u_dig1.beats_taken == window_start && header_loads1 == loads, $sformatf(
              "%s: the header still waited when ENABLE rose", what));

        if (hold_w) begin
          repeat (200) @(posedge clk);
          u_mem1.aw_ready_pct = 70;
          u_mem1.w_ready_pct  = 70;
        end
      end
    join
    check(header_loads1 > loads_start + longint'(lengths.size() - 1), $sformatf(
          "%s: the waiting header was loaded after the enable", what));
    u_dig1.stall_pct = 20;
    c += 32'(lengths.size());
    set_release(1, c);
    for (int k = 0; k < 3; k++) send(1, c++, model.n_r());
    settle(1, what);
    finish_geometry(1, old, $sformatf("%s, old ring", what));
  endtask

  // New geometries of channel 1 meeting taken headers in its stalled input.
  // The RD channel stalls while it pads the 4-sample pulse. The CS gather does
  // not, so there the W channel is held and the gather waits on the drain of
  // the group before.
  task automatic run_geometry_in_stall();
    if (CS) begin
      geometry_in_stall("new geometry while a header and a sample wait", '{4, 13, 303}, 16, 1, 1'b1,
                        9, 3, 40'hB3_0000_1040, 40'hB3_4000_0080);
      geometry_in_stall("shorter N_r while a header waits", '{4, 14, 303}, 16, 1, 1'b1, 8, 2,
                        40'hA5_0000_0840, 40'hA5_1000_0FC0);
    end else begin
      geometry_in_stall("new geometry while a header and a sample wait", '{4, 0, 0, 303}, 3, 1,
                        1'b0, 9, 3, 40'hB3_0000_1040, 40'hB3_4000_0080);
      geometry_in_stall("shorter N_r while two headers wait", '{4, 0, 0, 0, 303}, 4, 2, 1'b0, 8, 2,
                        40'hA5_0000_0840, 40'hA5_1000_0FC0);
    end
  endtask

  // Cut markers of channel 1 that met a stall, counted for the log
  longint stalled_cut_cycles;
  longint late_cuts;
  longint cuts_after_rise;
  always @(posedge clk) begin
    if (u_dut.u_chan1.u_hdr.u_hdr_chk.cut_owed && !u_dut.u_chan1.u_hdr.stage1_ready)
      stalled_cut_cycles++;
    if (u_dut.u_chan1.u_hdr.u_hdr_chk.cut_marker) begin
      if (u_dut.u_chan1.u_hdr.u_hdr_chk.due_count != '0) late_cuts++;
      if (u_dut.u_chan1.u_hdr.enable) cuts_after_rise++;
    end
  end

  // Random rounds on channel 1. Each round sends two to four pulses of random
  // lengths and takes ENABLE low one to three times, for 1 to 4 cycles each,
  // at a random point in them. A third of the rounds write a new ring geometry
  // in the first low, and the W channel runs at 70 % or 10 % or is held
  // through the lows. The round ends with full pulses, then the model is
  // compared, with the old ring too after a geometry change.
  task automatic run_cut_random(input int rounds);
    ingest_model model = u_dig1.model;
    bit [31:0] c = 32'd1000;
    bit use_b = 1'b1;
    set_enable(1, 1'b0);
    configure(1, 8, 3, 40'hA5_0000_0840, 40'hA5_1000_0FC0, 64, 4);
    model.status_known.delete();
    model.data_known.delete();
    set_enable(1, 1'b1);
    u_dig1.send_samples(1, 1'b1);
    set_release(1, c);
    for (int i = 0; i < 8; i++) send(1, c++, model.n_r());
    settle(1, "random cuts, warm-up");
    c += 32'd4;

    for (int r = 0; r < rounds; r++) begin
      int pulses = $urandom_range(4, 2);
      int lengths[$];
      int total = 0;
      int n_r = model.n_r();
      int mode = $urandom_range(2);
      bit geo = $urandom_range(2) == 0;
      bit held = mode == 2;
      ingest_model old;

      // Lengths around the pulse ends, or anywhere
      for (int i = 0; i < pulses; i++) begin
        int pick = $urandom_range(7);
        int len;
        case (pick)
          0: len = 0;
          1: len = 1;
          2: len = 3;
          3: len = 4;
          4: len = n_r - 1;
          5: len = n_r;
          6: len = n_r + 2;
          default: len = $urandom_range(300, 5);
        endcase
        lengths.push_back(len);
        total += len + 1;
      end
      $display("%0t random cuts round %0d: count %h, lengths %p, geometry %0d, mode %0d", $time, r,
               c, lengths, geo, mode);

      set_release(1, c);
      u_dig1.stall_pct = $urandom_range(1) ? 0 : 20;
      if (held) begin
        u_mem1.aw_ready_pct = 0;
        u_mem1.w_ready_pct  = 0;
      end else begin
        u_mem1.w_ready_pct = (mode == 1) ? 10 : 70;
      end
      fork
        foreach (lengths[i]) send(1, c + 32'(i), lengths[i]);
        begin
          int lows = $urandom_range(3, 1);
          repeat ($urandom_range(total + 20)) @(posedge clk);
          for (int t = 0; t < lows; t++) begin
            ctl.cfg[1].enable <= 1'b0;
            if (geo && t == 0) begin
              repeat (2) @(posedge clk);
              if (use_b) change_geometry(1, 9, CS ? 3 : 2, 40'hB3_0000_1040, 40'hB3_4000_0080, old);
              else change_geometry(1, 8, 3, 40'hA5_0000_0840, 40'hA5_1000_0FC0, old);
              repeat ($urandom_range(4, 2)) @(posedge clk);
            end else begin
              repeat ($urandom_range(4, 1)) @(posedge clk);
            end
            ctl.cfg[1].enable <= 1'b1;
            repeat ($urandom_range(3, 1)) @(posedge clk);
          end
          if (held) begin
            repeat ($urandom_range(300, 20)) @(posedge clk);
            u_mem1.aw_ready_pct = 70;
            u_mem1.w_ready_pct  = 70;
          end
        end
      join

      u_mem1.w_ready_pct = 70;
      u_dig1.stall_pct   = 20;
      c += 32'(pulses + $urandom_range(3));
      set_release(1, c);
      for (int i = 0; i < 3; i++) send(1, c++, model.n_r());
      while (CS && c[1:0] != 2'd0) send(1, c++, model.n_r());
      settle(1, $sformatf("random cuts round %0d", r));
      if (geo) begin
        finish_geometry(1, old, $sformatf("random cuts round %0d, old ring", r));
        use_b = !use_b;
      end
      c += 32'd4;
    end
    $display(
        "random cuts: %0d rounds, %0d cycles with a cut waiting, %0d cuts late, %0d after a rise",
        rounds, stalled_cut_cycles, late_cuts, cuts_after_rise);
  endtask

  initial begin
    ctl.cfg = '0;
    ctl.release_pt = '0;
    ctl.pend_valid = '0;
    ctl.pend_channel = '0;
    ctl.pend_last = '0;
    void'($value$plusargs("batches=%d", batches));
    void'($value$plusargs("cut_rounds=%d", cut_rounds));
    configure(0, 8, 4, 40'h00_2000_0FC0, 40'h00_3000_0000, 8, 16);
    configure(1, 10, 3, 40'hA5_0000_0840, 40'hA5_1000_0FC0, 64, 4);
    ctl.cfg[0].enable <= 1'b1;
    ctl.cfg[1].enable <= 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Both channels start in the middle of a pulse, which is discarded
    fork
      u_dig0.send_samples(40, 1'b1);
      u_dig1.send_samples(70, 1'b1);
    join

    fork
      run_channel(0, 32'd100);
      run_channel(1, 32'h7FFF_FF00);
    join

    run_rate(16);

    // Reset in the middle of pulses on both channels, then stream on
    fork
      send(0, u_dig0.model.expect_count, u_dig0.model.n_r());
      send(1, u_dig1.model.expect_count, u_dig1.model.n_r());
      begin
        repeat (150) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        u_dig0.model.reset();
        u_dig1.model.reset();
        rst_n <= 1'b1;
      end
    join
    fork
      begin
        bit [31:0] c = 32'd5000;
        set_release(0, c);
        for (int k = 0; k < 6; k++) send(0, c++, u_dig0.model.n_r());
        settle(0, "after reset");
      end
      begin
        bit [31:0] c = 32'd0;
        set_release(1, c);
        for (int k = 0; k < 6; k++) send(1, c++, u_dig1.model.n_r());
        settle(1, "after reset");
      end
    join

    // Padding of empty and one-sample pulses against a slow W channel
    u_mem0.w_ready_pct = 10;
    u_mem1.w_ready_pct = 10;
    fork
      begin
        bit [31:0] c;
        c = u_dig0.model.expect_count;
        set_release(0, c);
        for (int k = 0; k < 6; k++) send(0, c++, k % 2);
        settle(0, "padding against W backpressure");
      end
      begin
        bit [31:0] c;
        c = u_dig1.model.expect_count;
        set_release(1, c);
        for (int k = 0; k < 6; k++) send(1, c++, k % 2);
        settle(1, "padding against W backpressure");
      end
    join
    u_mem0.w_ready_pct = 70;
    u_mem1.w_ready_pct = 70;

    fork
      run_geometry(0);
      run_geometry(1);
    join

    run_enable_cuts();
    run_geometry_in_stall();
    run_cut_random(cut_rounds);

    if (CS) begin
      $display("early group writes for pending jobs: %0d and %0d", u_dig0.model.early_writes,
               u_dig1.model.early_writes);
      check(u_dig0.model.early_writes > 4 && u_dig1.model.early_writes > 4,
            "early group writes for pending jobs were exercised");
    end
    check(u_mem0.violations == 0 && u_mem1.violations == 0, "memory model saw no protocol error");
    check(
        u_order0.violations == 0 && u_order1.violations == 0
          && u_order0.status_checks > 0 && u_order1.status_checks > 0,
        "status words follow their samples' responses");
    $display("tb_ingest (%s build): %0d passed, %0d failed", CS ? "CS" : "RD", passed, failed);
    if (failed != 0) $fatal(1, "tb_ingest failed");
    $finish;
  end

  initial begin
    int rounds = CUT_ROUNDS;
    void'($value$plusargs("cut_rounds=%d", rounds));
    #20ms;
    if (rounds > CUT_ROUNDS) repeat (ROUND_CYCLES * longint'(rounds - CUT_ROUNDS)) @(posedge clk);
    $display("tb_ingest: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ingest timed out");
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME       ("tb_ingest"),
      .LABEL      (CS ? "tb_ingest (CS build)" : "tb_ingest (RD build)"),
      .LIMIT      (CS ? 64'd1_200_000 : 64'd1_050_000),
      .RUNS_ARG   ("batches"),
      .RUNS       (8),
      .STEPS_ARG  ("cut_rounds"),
      .STEPS      (CUT_ROUNDS),
      .STEP_CYCLES(ROUND_CYCLES)
  ) u_watchdog (
      .clk        (clk),
      .passed     (passed),
      .failed     (failed),
      .case_failed(1'b0)
  );

endmodule
