// Expected behaviour of one ingest channel, from the digitizer, ring and
// release point rules of the interface specification
package tb_ingest_model_pkg;
  import lip_pkg::*;

  class ingest_model;

    localparam int FLAG_ZERO_FILLED = 1;
    localparam int FLAG_PADDED = 2;
    localparam int FLAG_TRUNCATED = 4;
    localparam int FLAG_WRITE_ERROR = 8;

    typedef enum {
      PULSE_NONE,
      PULSE_WRITE,
      PULSE_DROP
    } pulse_mode_e;

    // Configuration, cs selects the four-pulse gather of the CS build
    bit cs;
    int log2_nr;
    int log2_slots;
    addr_t ring_base;
    addr_t status_base;
    bit [31:0] gap_limit;
    bit [31:0] dup_window;
    bit [31:0] release_pt;

    // Framing
    bit discard;
    bit in_packet;
    bit have_expect;
    bit [31:0] expect_count;

    // Pulse in progress
    pulse_mode_e mode;
    bit [31:0] pulse_count;
    int received;
    bit [31:0] pulse_data[$];

    // Counters
    longint unsigned pulses;
    longint unsigned samples;
    bit [31:0] gap_events;
    bit [31:0] gap_pulses;
    bit [31:0] first_missing;
    bit [31:0] duplicates;
    bit [31:0] resyncs;
    bit [31:0] short_pulses;
    bit [31:0] long_pulses;
    bit [31:0] overflows;
    bit [31:0] write_errors;
    longint sum_i;
    longint sum_q;
    longint unsigned power;
    bit [31:0] last_count;
    bit last_valid;

    // Expected ring, per slot
    bit status_known[int];
    bit [31:0] status_count[int];
    bit [3:0] status_flags[int];
    bit data_known[int];
    bit [31:0] data[int][$];

    // Slots whose sample or status writes the memory model answers with an error
    bit error_slot[int];
    bit error_status[int];

    // CS build: lanes of the group being gathered, and last counts of pending jobs
    bit [31:0] open_count[$];
    bit open_written[$];
    bit [3:0] open_flags[$];
    bit [31:0] open_data[4][$];
    bit [31:0] pending_last[int];
    bit filling;
    int early_writes;

    function new();
      reset();
    endfunction

    function int n_r();
      return 1 << log2_nr;
    endfunction

    function void reset();
      discard = 1;
      in_packet = 0;
      have_expect = 0;
      expect_count = 0;
      mode = PULSE_NONE;
      pulses = 0;
      samples = 0;
      gap_events = 0;
      gap_pulses = 0;
      first_missing = 0;
      duplicates = 0;
      resyncs = 0;
      short_pulses = 0;
      long_pulses = 0;
      overflows = 0;
      write_errors = 0;
      sum_i = 0;
      sum_q = 0;
      power = 0;
      last_count = 0;
      last_valid = 0;
      status_known.delete();
      status_count.delete();
      status_flags.delete();
      data_known.delete();
      data.delete();
      open_count.delete();
      open_written.delete();
      open_flags.delete();
    endfunction

    // A new ring geometry applies from the first pulse taken after the next
    // enable. It is set while the channel is disabled, after the cut pulse has
    // been finished here under the old one, and the ring starts empty. A copy
    // taken before keeps the expected contents of the old ring.
    function void start_ring(int new_log2_nr, int new_log2_slots, addr_t new_ring_base,
                             addr_t new_status_base);
      log2_nr = new_log2_nr;
      log2_slots = new_log2_slots;
      ring_base = new_ring_base;
      status_base = new_status_base;
      status_known.delete();
      status_count.delete();
      status_flags.delete();
      data_known.delete();
      data.delete();
    endfunction

    function bit has_room(bit [31:0] count);
      bit [31:0] ahead;
      ahead = count - release_pt;
      return (ahead < (32'd1 << log2_slots)) || ahead[31];
    endfunction

    function int slot_of(bit [31:0] count);
      return int'(count & ((32'd1 << log2_slots) - 1));
    endfunction

    // CS build: a group write of the open lanes. An error byte in a written
    // lane fails its block beat, and all written lanes of the write are
    // marked. The status beat holds the records of the written lanes.
    function void commit();
      bit data_error = 0;
      bit status_error = 0;
      if (open_count.size() == 0) return;
      foreach (open_count[i]) begin
        if (open_written[i] && error_slot.exists(slot_of(open_count[i]))) begin
          data_error = 1;
          write_errors++;
        end
        if (open_written[i] && error_status.exists(slot_of(open_count[i]))) status_error = 1;
      end
      if (status_error) write_errors++;
      foreach (open_count[i]) begin
        int slot = slot_of(open_count[i]);
        int lane = int'(open_count[i][1:0]);
        if (!open_written[i]) continue;
        data_known[slot] = !data_error;
        data[slot] = open_data[lane];
        while (data[slot].size() < n_r()) data[slot].push_back(0);
        status_known[slot] = !status_error;
        status_count[slot] = open_count[i];
        status_flags[slot] = open_flags[i] | (data_error ? 4'(FLAG_WRITE_ERROR) : 4'd0);
      end
      last_count = open_count[open_count.size()-1];
      last_valid = 1;
      open_count.delete();
      open_written.delete();
      open_flags.delete();
    endfunction

    function void add_lane(bit [31:0] count, bit written, bit [3:0] flags);
      int lane = int'(count[1:0]);
      if (open_count.size() > 0) begin
        bit [31:0] top = open_count[open_count.size()-1];
        if (count[31:2] != top[31:2] || count[1:0] <= top[1:0]) commit();
      end
      open_count.push_back(count);
      open_written.push_back(written);
      open_flags.push_back(flags);
      open_data[lane] = pulse_data;
      if (lane == 3) commit();
      else if (!filling) check_pending();
    endfunction

    // Between pulses the open group is written if it holds a pending count
    function void check_pending();
      foreach (pending_last[i]) begin
        foreach (open_count[j]) begin
          if (open_count[j] == pending_last[i]) begin
            early_writes++;
            commit();
            return;
          end
        end
      end
    endfunction

    // A pending job's last count: the open group is written if it holds it
    function void set_pending(int index, bit [31:0] count);
      pending_last[index] = count;
      if (!in_packet) check_pending();
    endfunction

    function void write_slot(bit [31:0] count, bit [3:0] flags);
      int slot;
      if (cs) begin
        add_lane(count, 1, flags);
        return;
      end
      slot = int'(count & ((32'd1 << log2_slots) - 1));
      if (error_slot.exists(slot)) begin
        flags |= FLAG_WRITE_ERROR;
        write_errors++;
        data_known[slot] = 0;
      end else begin
        data_known[slot] = 1;
        data[slot] = pulse_data;
        while (data[slot].size() < n_r()) data[slot].push_back(0);
      end
      if (error_status.exists(slot)) begin
        write_errors++;
        status_known[slot] = 0;
      end else begin
        status_known[slot] = 1;
        status_count[slot] = count;
        status_flags[slot] = flags;
      end
      last_count = count;
      last_valid = 1;
    endfunction

    function void drop(bit [31:0] count);
      overflows++;
      if (cs) begin
        pulse_data.delete();
        add_lane(count, 0, 0);
        return;
      end
      last_count = count;
      last_valid = 1;
    endfunction

    function void header(bit [31:0] count);
      bit [31:0] ahead;
      ahead = count - expect_count;
      if (have_expect && ahead != 0) begin
        if (ahead <= gap_limit) begin
          gap_events++;
          gap_pulses += ahead;
          first_missing = expect_count;
          filling = 1;
          for (bit [31:0] i = 0; i < ahead; i++) begin
            pulse_data.delete();
            if (has_room(expect_count + i)) write_slot(expect_count + i, FLAG_ZERO_FILLED);
            else drop(expect_count + i);
          end
          filling = 0;
        end else if (!ahead[31] || (-ahead) > dup_window) begin
          resyncs++;
          if (cs) commit();
        end else begin
          duplicates++;
          mode = PULSE_DROP;
          return;
        end
      end
      expect_count = count + 1;
      have_expect  = 1;
      pulse_data.delete();
      received = 0;
      if (has_room(count)) begin
        pulses++;
        mode = PULSE_WRITE;
        pulse_count = count;
      end else begin
        drop(count);
        mode = PULSE_DROP;
      end
    endfunction

    function void sample (bit [31:0] value);
      if (mode != PULSE_WRITE) return;
      received++;
      if (received <= n_r()) begin
        pulse_data.push_back(value);
        samples++;
        sum_i += longint'($signed(value[15:0]));
        sum_q += longint'($signed(value[31:16]));
        power += longint'($signed(
            value[15:0]
        ) * $signed(
            value[15:0]
        )) + longint'($signed(
            value[31:16]
        ) * $signed(
            value[31:16]
        ));
      end
    endfunction

    function void end_pulse();
      bit [3:0] flags;
      if (mode == PULSE_WRITE) begin
        flags = 0;
        if (received < n_r()) begin
          flags |= FLAG_PADDED;
          short_pulses++;
        end
        if (received > n_r()) begin
          flags |= FLAG_TRUNCATED;
          long_pulses++;
        end
        write_slot(pulse_count, flags);
      end
      mode = PULSE_NONE;
      in_packet = 0;
    endfunction

    // One beat taken by the channel
    function void beat(bit [31:0] value, bit last, bit enabled);
      if (!enabled) return;
      if (discard) begin
        if (last) discard = 0;
        return;
      end
      if (!in_packet) begin
        header(value);
        in_packet = 1;
      end else begin
        sample (value);
      end
      if (last) end_pulse();
    endfunction

    // ENABLE falls while the stream is idle
    function void disable_channel();
      if (in_packet) end_pulse();
      if (cs) commit();
      discard = 1;
      have_expect = 0;
    endfunction

    function void clear_pending();
      pending_last.delete();
    endfunction

    // Byte offset of sample i of a slot in the ring
    function longint unsigned sample_offset(int slot, int i);
      if (cs) return (longint'(i >> 1) << (log2_slots + 3)) + longint'(slot) * 8 + (i & 1) * 4;
      return (longint'(slot) << (log2_nr + 2)) + longint'(i) * 4;
    endfunction

    // Counters against the channel's statistics, returning the mismatches
    function int compare(ingest_stat_t stat, string phase);
      int errors = 0;
      if (stat.pulses != pulses) begin
        $display("ERROR %s pulses %0d, expected %0d", phase, stat.pulses, pulses);
        errors++;
      end
      if (stat.samples != samples) begin
        $display("ERROR %s samples %0d, expected %0d", phase, stat.samples, samples);
        errors++;
      end
      if (stat.gap_events != gap_events || stat.gap_pulses != gap_pulses
          || stat.first_missing != first_missing) begin
        $display("ERROR %s gaps %0d %0d first %h, expected %0d %0d %h", phase, stat.gap_events,
                 stat.gap_pulses, stat.first_missing, gap_events, gap_pulses, first_missing);
        errors++;
      end
      if (stat.duplicates != duplicates || stat.resyncs != resyncs) begin
        $display("ERROR %s duplicates %0d resyncs %0d, expected %0d %0d", phase, stat.duplicates,
                 stat.resyncs, duplicates, resyncs);
        errors++;
      end
      if (stat.short_pulses != short_pulses || stat.long_pulses != long_pulses) begin
        $display("ERROR %s short %0d long %0d, expected %0d %0d", phase, stat.short_pulses,
                 stat.long_pulses, short_pulses, long_pulses);
        errors++;
      end
      if (stat.overflows != overflows || stat.write_errors != write_errors) begin
        $display("ERROR %s overflows %0d write errors %0d, expected %0d %0d", phase,
                 stat.overflows, stat.write_errors, overflows, write_errors);
        errors++;
      end
      if (stat.last_valid != last_valid || stat.last_count != last_count) begin
        $display("ERROR %s last count %h (%0d), expected %h (%0d)", phase, stat.last_count,
                 stat.last_valid, last_count, last_valid);
        errors++;
      end
      if (stat.sum_i != sum_i || stat.sum_q != sum_q || stat.power != power) begin
        $display("ERROR %s sums %0d %0d %0d, expected %0d %0d %0d", phase, $signed(stat.sum_i),
                 $signed(stat.sum_q), stat.power, sum_i, sum_q, power);
        errors++;
      end
      return errors;
    endfunction

  endclass

endpackage
