// AXI4 memory with random latency and backpressure; storage is in C
module tb_axi_mem
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic block_rst_n,

    input  logic [ 3:0] awid,
    input  logic [39:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic        awlock,
    input  logic [ 3:0] awcache,
    input  logic [ 2:0] awprot,
    input  logic [ 3:0] awqos,
    input  logic        awvalid,
    output logic        awready,

    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,

    output logic [3:0] bid,
    output logic [1:0] bresp,
    output logic       bvalid,
    input  logic       bready,

    input  logic [ 3:0] arid,
    input  logic [39:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic        arlock,
    input  logic [ 3:0] arcache,
    input  logic [ 2:0] arprot,
    input  logic [ 3:0] arqos,
    input  logic        arvalid,
    output logic        arready,

    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  typedef struct {
    longint address;
    longint last_byte;
    int beats;
    logic [3:0] id;
    logic [1:0] resp;
    longint due;
  } burst_t;

  typedef struct {
    longint low;
    longint high;
    bit on_read;
    bit on_write;
    logic [1:0] resp;
  } error_range_t;

  // Knobs
  int aw_stall_pct = 20;
  int w_stall_pct = 20;
  int ar_stall_pct = 20;
  int b_gap_pct = 10;
  int r_gap_pct = 10;
  int latency_min = 100;
  int latency_max = 250;
  int aw_depth = 16;
  int ar_depth = 256;
  bit check_hazards = 1;
  error_range_t errors[$];

  // AW is held low from the first erroring read accepted until its first
  // beat is taken, so that write bursts queue up behind a read in flight.
  // The hold ends after aw_hold_limit cycles anyway, to avoid a deadlock
  // where the reads wait for the writes.
  bit aw_hold_on_read_error;
  int aw_hold_limit = 2000;
  bit aw_holding;
  longint aw_hold_cycles;
  int aw_holds_ended_by_error;

  // Statistics and violations
  longint cycle;
  longint aw_count;
  longint ar_count;
  longint w_beats;
  longint r_beats;
  longint write_errors_sent;
  longint read_errors_sent;
  int reads_in_flight;
  int reads_in_flight_max;
  longint first_error_address = -1;
  longint watch_low = -1;
  longint watch_high = -1;
  longint watch_reads;
  int violations;

  // Every W beat while logging is on, for tests that check where writes land
  bit log_writes;
  tb_write_beat_t write_log[$];

  // Pass boundaries of one area in runs without STEP. Copy k is taken at the
  // first read of the area after k full writes of it, which for the work
  // buffer is the start of the pass that reads what the last one wrote.
  longint snapshot_low = -1;
  longint snapshot_bytes;
  longint snapshot_written;
  int snapshots_wanted;
  int snapshots_taken;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  logic [255:0] r_data[$];
  int w_beat;
  int r_beat;
  longint last_r_due;

  // Previous cycle, for handshake stability
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  logic block_was_running;
  logic [68:0] aw_held;
  logic [288:0] w_held;
  logic [68:0] ar_held;

  function automatic void violation(string what);
    violations++;
    if (violations <= 20) $display("FAIL [%0d] memory: %s", cycle, what);
  endfunction

  function automatic void add_error(longint low, longint high, bit on_read, bit on_write,
                                    logic [1:0] resp = 2'b10);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.on_read = on_read;
    range.on_write = on_write;
    range.resp = resp;
    errors.push_back(range);
  endfunction

  function automatic void clear_errors();
    errors.delete();
    first_error_address = -1;
  endfunction

  function automatic void snapshot_area(longint low, longint bytes, int copies);
    snapshot_low = low;
    snapshot_bytes = bytes;
    snapshot_written = 0;
    snapshots_wanted = copies;
    snapshots_taken = 0;
  endfunction

  function automatic bit in_snapshot(longint first, longint last);
    return snapshot_low >= 0 && first < snapshot_low + snapshot_bytes && last >= snapshot_low;
  endfunction

  function automatic int outstanding();
    return aw_queue.size() + b_queue.size() + r_queue.size() + (w_beat != 0 ? 1 : 0);
  endfunction

  // Stalls and latencies come from $urandom, or after timing_restart from
  // a generator of the memory's own, so that a test can run the same
  // timing again from a cycle it chooses. timing_release goes back to
  // $urandom.
  bit own_timing;
  longint unsigned timing_state;

  function automatic void timing_restart(longint unsigned seed);
    own_timing = 1;
    timing_state = seed != 0 ? seed : 64'h9E37_79B9_7F4A_7C15;
  endfunction

  function automatic void timing_release();
    own_timing = 0;
  endfunction

  // As $urandom_range(high, low)
  function automatic int draw(int high, int low);
    if (!own_timing) return $urandom_range(high, low);
    timing_state ^= timing_state << 13;
    timing_state ^= timing_state >> 7;
    timing_state ^= timing_state << 17;
    return low + int'(timing_state % 64'(high - low + 1));
  endfunction

  function automatic bit stall(int pct);
    return pct > 0 && draw(99, 0) < pct;
  endfunction

  function automatic logic [1:0] response_for(longint first, longint last, bit is_write);
    foreach (errors[i]) begin
      if ((is_write ? errors[i].on_write : errors[i].on_read) &&
          first <= errors[i].high && last >= errors[i].low)
        return errors[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic bit overlaps(const ref burst_t bursts[$], longint first, longint last);
    foreach (bursts[i]) begin
      if (first <= bursts[i].last_byte && last >= bursts[i].address) return 1;
    end
    return 0;
  endfunction

  // Address phase checks common to AW and AR
  function automatic burst_t address_phase(
      string channel, logic [3:0] id, logic [39:0] address, logic [7:0] len, logic [2:0] size,
      logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    burst_t entry;
    entry.address = longint'(address) & ~longint'(31);
    entry.beats = int'(len) + 1;
    entry.last_byte = entry.address + 32 * entry.beats - 1;
    entry.id = id;
    entry.resp = 2'b00;
    entry.due = 0;
    if (size != 3'd5) violation($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) violation($sformatf("%s burst type %0d", channel, burst));
    if (cache != 4'b0011 || lock != 1'b0 || prot != 3'd0 || qos != 4'd0)
      violation($sformatf("%s cache/lock/prot/qos %h/%b/%h/%h", channel, cache, lock, prot, qos));
    if ((entry.address >> 12) != (entry.last_byte >> 12))
      violation($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, address, entry.beats
                ));
    return entry;
  endfunction

  task automatic reset_state();
    aw_queue.delete();
    b_queue.delete();
    r_queue.delete();
    r_data.delete();
    w_beat = 0;
    r_beat = 0;
    aw_holding = 0;
    reads_in_flight = 0;
    last_r_due = 0;
    awready <= 1'b0;
    wready <= 1'b0;
    bvalid <= 1'b0;
    arready <= 1'b0;
    rvalid <= 1'b0;
    bid <= '0;
    bresp <= '0;
    rid <= '0;
    rdata <= '0;
    rresp <= '0;
    rlast <= 1'b0;
    aw_waiting <= 1'b0;
    w_waiting <= 1'b0;
    ar_waiting <= 1'b0;
    block_was_running <= 1'b0;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_state();
    end else begin

      // A block reset alone must find the port idle
      if (block_was_running && !block_rst_n && outstanding() != 0)
        violation($sformatf("block reset with %0d transactions outstanding", outstanding()));
      block_was_running <= block_rst_n;

      // Handshake stability
      if (block_rst_n) begin
        if (aw_waiting && (!awvalid || aw_held != {awid, awaddr, awlen, awsize, awburst, awlock,
                                                     awcache, awprot, awqos}))
          violation($sformatf(
                    "AW dropped or changed before awready: valid %b, %h to %h",
                    awvalid,
                    aw_held,
                    {
                      awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos
                    }
                    ));
        if (w_waiting && (!wvalid || w_held != {wdata, wstrb, wlast}))
          violation("W dropped or changed before wready");
        if (ar_waiting && (!arvalid || ar_held != {arid, araddr, arlen, arsize, arburst, arlock,
                                                     arcache, arprot, arqos}))
          violation("AR dropped or changed before arready");
        if (!bready || !rready) violation("bready or rready low outside reset");
      end
      aw_waiting <= block_rst_n && awvalid && !awready;
      w_waiting <= block_rst_n && wvalid && !wready;
      ar_waiting <= block_rst_n && arvalid && !arready;
      aw_held <= {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
      w_held <= {wdata, wstrb, wlast};
      ar_held <= {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};

      // Write address
      if (awvalid && awready) begin
        burst_t entry;
        entry = address_phase("AW", awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot,
                              awqos);
        entry.resp = response_for(entry.address, entry.last_byte, 1);
        if (entry.resp != 2'b00 && first_error_address < 0) first_error_address = awaddr;
        if (check_hazards && overlaps(r_queue, entry.address, entry.last_byte))
          violation($sformatf("write at %h overlaps a read in flight", awaddr));
        aw_queue.push_back(entry);
        aw_count++;
      end

      // Write data, applied unless the burst gets an error response
      if (wvalid && wready) begin
        burst_t entry;
        entry = aw_queue[0];
        if (entry.resp == 2'b00) tb_mem_write_beat(entry.address + 32 * w_beat, wdata, wstrb);
        if (log_writes) begin
          tb_write_beat_t logged;
          logged.cycle = cycle;
          logged.address = entry.address + 32 * w_beat;
          logged.strobe = wstrb;
          logged.id = entry.id;
          write_log.push_back(logged);
        end
        if (in_snapshot(entry.address + 32 * w_beat, entry.address + 32 * w_beat + 31))
          snapshot_written += $countones(wstrb);
        if (wlast != (w_beat == entry.beats - 1))
          violation($sformatf(
                    "wlast %0d on beat %0d of %0d at %h", wlast, w_beat, entry.beats, entry.address
                    ));
        w_beats++;
        w_beat++;
        if (w_beat == entry.beats) begin
          void'(aw_queue.pop_front());
          entry.due = cycle + draw(20, 2);
          b_queue.push_back(entry);
          w_beat = 0;
        end
      end

      // Write response
      if (bvalid && bready) begin
        void'(b_queue.pop_front());
      end
      if (!(bvalid && !bready)) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && !stall(b_gap_pct)) begin
          bvalid <= 1'b1;
          bid <= b_queue[0].id;
          bresp <= b_queue[0].resp;
          if (b_queue[0].resp != 2'b00) write_errors_sent++;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Read address, data captured at acceptance
      if (arvalid && arready) begin
        burst_t entry;
        entry = address_phase("AR", arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot,
                              arqos);
        entry.resp = response_for(entry.address, entry.last_byte, 0);
        if (entry.resp != 2'b00 && first_error_address < 0) first_error_address = araddr;
        if (entry.resp != 2'b00 && aw_hold_on_read_error) begin
          aw_hold_on_read_error = 0;
          aw_holding = 1;
          aw_hold_cycles = 0;
        end
        if (entry.address <= watch_high && entry.last_byte >= watch_low) watch_reads++;
        if (snapshots_taken < snapshots_wanted && in_snapshot(entry.address, entry.last_byte) &&
            snapshot_written >= (snapshots_taken + 1) * snapshot_bytes) begin
          tb_mem_snapshot(snapshots_taken, snapshot_low, snapshot_bytes);
          $display("memory: copy %0d of 0x%0h, %0d bytes, at the read of 0x%0h in cycle %0d",
                   snapshots_taken, snapshot_low, snapshot_bytes, entry.address, cycle);
          snapshots_taken++;
        end
        if (check_hazards && (overlaps(
                aw_queue, entry.address, entry.last_byte
            ) || overlaps(
                b_queue, entry.address, entry.last_byte
            )))
          violation($sformatf("read at %h overlaps a write in flight", araddr));
        entry.due = cycle + draw(latency_max, latency_min);
        if (entry.due < last_r_due) entry.due = last_r_due;
        last_r_due = entry.due;
        for (int beat = 0; beat < entry.beats; beat++) begin
          logic [255:0] data;
          tb_mem_read_beat(entry.address + 32 * beat, data);
          r_data.push_back(data);
        end
        r_queue.push_back(entry);
        ar_count++;
        reads_in_flight++;
        if (reads_in_flight > reads_in_flight_max) reads_in_flight_max = reads_in_flight;
      end

      // Read data, in order
      if (rvalid && rready) begin
        if (aw_holding && rresp != 2'b00) begin
          aw_holding = 0;
          aw_holds_ended_by_error++;
        end
        r_beats++;
        void'(r_data.pop_front());
        r_beat++;
        if (r_beat == r_queue[0].beats) begin
          if (r_queue[0].resp != 2'b00) read_errors_sent++;
          void'(r_queue.pop_front());
          reads_in_flight--;
          r_beat = 0;
        end
      end
      if (!(rvalid && !rready)) begin
        if (r_queue.size() != 0 && r_queue[0].due <= cycle && !stall(r_gap_pct)) begin
          rvalid <= 1'b1;
          rid <= r_queue[0].id;
          rdata <= r_data[0];
          rresp <= r_queue[0].resp;
          rlast <= r_beat == r_queue[0].beats - 1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Address and data ready
      if (aw_holding && ++aw_hold_cycles >= aw_hold_limit) aw_holding = 0;
      awready <= aw_queue.size() < aw_depth && !stall(aw_stall_pct) && !aw_holding;
      wready  <= aw_queue.size() != 0 && !stall(w_stall_pct);
      arready <= r_queue.size() < ar_depth && !stall(ar_stall_pct);
    end
  end

endmodule
