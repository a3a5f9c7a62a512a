// Testbench DPI imports and stimulus classes
package tb_pkg;

  // Memory storage
  import "DPI-C" function void tb_mem_read_beat(
    input longint address,
    output bit [255:0] data
  );
  import "DPI-C" function void tb_mem_write_beat(
    input longint address,
    input bit [255:0] data,
    input bit [31:0] strobe
  );
  import "DPI-C" function int tb_mem_read32(input longint address);
  import "DPI-C" function void tb_mem_write32(
    input longint address,
    input int value
  );
  import "DPI-C" function void tb_mem_fill(
    input longint address,
    input longint bytes,
    input int value
  );
  import "DPI-C" function void tb_mem_clear();
  import "DPI-C" function void tb_mem_snapshot(
    input int index,
    input longint address,
    input longint bytes
  );
  import "DPI-C" function real tb_wall_seconds();

  // Register map from the software header
  import "DPI-C" function int tb_reg_lookup(
    input string name,
    output int address,
    output int lsb,
    output int width
  );
  import "DPI-C" function int tb_reg_constant(
    input string name,
    output int value
  );
  import "DPI-C" function int tb_reg_mask(
    input string name,
    output int mask
  );
  import "DPI-C" function int tb_reg_shift(
    input string name,
    output int shift
  );

  // Scenes and the reference model
  import "DPI-C" function int tb_scene_word(
    input int channel,
    input int row,
    input int index
  );

  // Chain tests
  import "DPI-C" function int tb_chain_setup(
    input int kind,
    input int preload,
    input int channel,
    input int log2_nr,
    input int log2_np,
    input int log2_slots,
    input int p0,
    input longint ring_base,
    input longint status_base,
    input longint work_base,
    input longint out_base,
    input longint table_base,
    input int seed
  );
  import "DPI-C" function void tb_chain_preload();
  import "DPI-C" function void tb_chain_preload_ingest();
  import "DPI-C" function void tb_chain_take_ring();
  import "DPI-C" function longint tb_chain_get(input string name);
  import "DPI-C" function longint tb_chain_pass(
    input int pass,
    input int compare
  );
  import "DPI-C" function longint tb_chain_pass_snapshot(
    input int pass,
    input int index
  );
  import "DPI-C" function int tb_chain_slot_bad();
  import "DPI-C" function int tb_chain_measure(input int point);
  import "DPI-C" function real tb_chain_figure(input string name);
  import "DPI-C" function void tb_chain_variant(input int variant);
  import "DPI-C" function void tb_chain_generated(input int on);
  import "DPI-C" function real tb_chain_shifts(input string name);
  import "DPI-C" function void tb_chain_format(
    input int format,
    input int looks_range,
    input int looks_azimuth,
    input int scale
  );
  import "DPI-C" function real tb_chain_mean_power();
  import "DPI-C" function int tb_chain_float_word(input real value);
  import "DPI-C" function void tb_chain_centroid(
    input longint re,
    input longint im,
    output int dc_fraction,
    output int dc_ambiguity,
    output int azimuth_start
  );
  import "DPI-C" function void tb_chain_update(
    input int dc_fraction,
    input int dc_ambiguity,
    input int azimuth_start
  );
  import "DPI-C" function real tb_chain_model_centroid();
  import "DPI-C" function int tb_chain_out_saturated();
  import "DPI-C" function void tb_chain_fill(
    input longint address,
    input longint bytes,
    input int value
  );
  import "DPI-C" function longint tb_chain_compare_area(
    input longint address,
    input longint bytes
  );
  import "DPI-C" function int tb_chain_keep_output(input int index);
  import "DPI-C" function longint tb_chain_compare_kept(
    input int index,
    input longint out_base
  );

  // Ingest reference of the statistics test
  import "DPI-C" function void tb_ingest_init(
    input int channel,
    input int log2_nr,
    input int log2_slots,
    input longint ring_base,
    input longint status_base,
    input int gap_limit,
    input int dup_window
  );
  import "DPI-C" function void tb_ingest_release(
    input int channel,
    input int point
  );
  import "DPI-C" function void tb_ingest_unsync(input int channel);
  import "DPI-C" function void tb_ingest_packet(
    input int channel,
    input int count,
    input int length
  );
  import "DPI-C" function longint tb_ingest_stat(
    input int channel,
    input string name
  );
  import "DPI-C" function longint tb_ingest_compare(input int channel);
  import "DPI-C" function void tb_ingest_sample(
    input int channel,
    input int index,
    input int value
  );
  import "DPI-C" function void tb_ingest_taken(
    input int channel,
    input int count,
    input int length
  );
  import "DPI-C" function void tb_ingest_geometry(
    input int channel,
    input int log2_nr,
    input int log2_slots,
    input longint ring_base,
    input longint status_base
  );
  import "DPI-C" function void tb_ingest_fill(
    input longint address,
    input longint bytes,
    input int value
  );
  import "DPI-C" function void tb_ingest_forget();
  import "DPI-C" function int tb_ingest_written(input longint beat_address);
  import "DPI-C" function longint tb_ingest_compare_area(
    input longint address,
    input longint bytes
  );

  import "DPI-C" function void tb_chain_mode(input int mode);
  import "DPI-C" function void tb_cs_variant(input int variant);

  // CS ingest model
  import "DPI-C" function int tb_cs_ingest_init(
    input int channel,
    input int log2_nr,
    input int log2_slots,
    input longint ring_base,
    input longint status_base,
    input int gap_limit,
    input int dup_window
  );
  import "DPI-C" function void tb_cs_ingest_sample(
    input int channel,
    input int index,
    input int value
  );
  import "DPI-C" function void tb_cs_ingest_packet(
    input int channel,
    input int count,
    input int length,
    input int release_point,
    input int flush,
    input int flush_valid
  );
  import "DPI-C" function longint tb_cs_ingest_stat(
    input int channel,
    input string name
  );
  import "DPI-C" function longint tb_cs_ingest_compare(input int channel);
  import "DPI-C" function void tb_cs_ingest_reset(input int channel);
  import "DPI-C" function void tb_cs_ingest_disable(input int channel);
  import "DPI-C" function void tb_cs_ingest_limits(
    input int channel,
    input int gap_limit,
    input int dup_window
  );
  import "DPI-C" function int tb_cs_ingest_error(
    input int channel,
    input longint low,
    input longint high
  );
  import "DPI-C" function void tb_cs_ingest_clear_errors(input int channel);
  import "DPI-C" function void tb_cs_ingest_geometry(
    input int channel,
    input int log2_nr,
    input int log2_slots,
    input longint ring_base,
    input longint status_base
  );
  import "DPI-C" function void tb_cs_ingest_fill(
    input longint address,
    input longint bytes,
    input int value
  );
  import "DPI-C" function void tb_cs_ingest_forget();
  import "DPI-C" function int tb_cs_ingest_written(input longint beat_address);
  import "DPI-C" function longint tb_cs_ingest_compare_area(
    input longint address,
    input longint bytes
  );
  import "DPI-C" function int tb_cs_ingest_slot_bad(
    input int channel,
    input int p0,
    input int pulses
  );

  // CS centroid estimate and the UPDATE that follows it
  import "DPI-C" function real tb_cs_centroid(
    input longint real_sum,
    input longint imaginary_sum,
    input int ambiguity
  );
  import "DPI-C" function int tb_cs_geometry_word(
    input real centroid,
    input int log2_nr,
    input int log2_np,
    input int chirp_length,
    input int aperture,
    input int word
  );
  import "DPI-C" function void tb_cs_model_update(input int ambiguity);

  // Port logs: a stream beat taken, an APB write access, a W beat
  typedef struct {
    longint cycle;
    logic [31:0] data;
    bit last;
  } tb_beat_t;

  typedef struct {
    longint cycle;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
  } tb_apb_write_t;

  typedef struct {
    longint cycle;
    longint address;
    logic [31:0] strobe;
    logic [3:0] id;
  } tb_write_beat_t;

  // Ring geometry of a channel, as CHn_CFG and the bases hold it
  typedef struct {
    int log2_nr;
    int log2_slots;
    longint ring_base;
    longint status_base;
  } tb_geometry_t;

  // Pattern sample of pulse count and index, different per channel
  function automatic logic [31:0] pattern_sample(int channel, logic [31:0] count, int index);
    logic [31:0] x;
    x = count * 32'h9E37_79B1 ^ (32'(index) * 32'h85EB_CA77) ^ (32'(channel) << 29);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  // One digitizer packet
  class tb_pulse;
    int channel;
    logic [31:0] count;
    int length;
    bit header = 1;
    int scene_row = -1;
    int stall_pct = 0;
    int stall_at = -1;
    int stall_cycles = 0;

    function new(int channel, logic [31:0] count, int length);
      this.channel = channel;
      this.count   = count;
      this.length  = length;
    endfunction

    function logic [31:0] sample (int index);
      if (scene_row >= 0) return tb_scene_word(channel, scene_row, index);
      return pattern_sample(channel, count, index);
    endfunction
  endclass

  // A job as firmware writes it into the staging bank
  class tb_job;
    int tag;
    int channel;
    int mode = 0;
    bit replica = 0;
    bit hold = 0;
    int format = 0;
    int looks_range = 1;
    int looks_azimuth = 1;
    int log2_nr = 8;
    int log2_np = 8;
    int chirp_length = 32;
    int aperture = 32;
    int azimuth_start = 16;
    logic [31:0] p0 = 0;
    longint work_base;
    longint out_base;
    int out_stride;
    longint rtable_base;
    longint atable_base;
    longint dce_base;
    longint aux_base;
    logic [31:0] out_scale = 32'h3F80_0000;
    logic [31:0] geo[32];

    function int range_cells();
      return 1 << log2_nr;
    endfunction

    function int pulses();
      return 1 << log2_np;
    endfunction

    function int valid_cells();
      return range_cells() - chirp_length;
    endfunction

    function int output_samples();
      return pulses() - aperture;
    endfunction
  endclass

  // Completion record as read from the registers
  typedef struct {
    bit valid;
    int tag;
    int slot;
    int channel;
    logic [31:0] status;
    longint error_address;
    int slot_bad;
    int nonfinite;
  } tb_record_t;

  // Expected ingest state of one channel, from the header outcome rules
  class tb_ingest_model;
    int channel;
    int log2_nr;
    int log2_slots;
    longint ring_base;
    longint status_base;
    logic [31:0] gap_limit = 64;
    logic [31:0] dup_window = 16;
    logic [31:0] release_point = 0;

    bit have_count;
    logic [31:0] expected;
    bit discard_next = 1;
    bit error_slot[int];

    // Slot contents, a null pulse is a zero fill
    tb_pulse slot_pulse[int];
    logic [31:0] slot_count[int];
    logic [3:0] slot_flags[int];

    // Counters, with the alternatives the specification leaves open
    longint pulses;
    longint pulses_with_fills;
    longint samples_stored;
    longint samples_received;
    longint sum_i_stored;
    longint sum_i_received;
    longint sum_q_stored;
    longint sum_q_received;
    longint power_stored;
    longint power_received;
    int gap_events;
    int gap_pulses;
    logic [31:0] gap_first;
    int duplicates;
    int resyncs;
    int short_pulses;
    int long_pulses;
    int overflows;
    int write_errors;
    logic [31:0] last_count;
    bit last_valid;
    int gaps_seen;
    int resyncs_seen;
    int overflows_seen;

    function new(int channel);
      this.channel = channel;
    endfunction

    function int range_cells();
      return 1 << log2_nr;
    endfunction

    function int slot_of(logic [31:0] count);
      return int'(count & ((32'd1 << log2_slots) - 1));
    endfunction

    function bit fits(logic [31:0] count);
      logic [31:0] distance;
      distance = count - release_point;
      return distance < (32'd1 << log2_slots) || distance >= 32'h8000_0000;
    endfunction

    function void move_floor(logic [31:0] value);
      if (value - release_point < 32'h8000_0000) release_point = value;
    endfunction

    // One pulse into its slot, or dropped when the slot is not released
    function void store(logic [31:0] count, tb_pulse pulse, logic [3:0] flags);
      int slot;
      last_count = count;
      last_valid = 1;
      if (!fits(count)) begin
        overflows++;
        overflows_seen++;
        return;
      end
      slot = slot_of(count);
      if (error_slot.exists(slot)) begin
        flags[3] = 1'b1;
        write_errors++;
      end
      slot_pulse[slot] = pulse;
      slot_count[slot] = count;
      slot_flags[slot] = flags;
      pulses_with_fills++;
      if (pulse != null) pulses++;
    endfunction

    function void add_statistics(tb_pulse pulse);
      for (int index = 0; index < pulse.length; index++) begin
        logic [31:0] word;
        longint i_value;
        longint q_value;
        word = pulse.sample(index);
        i_value = longint'($signed(word[15:0]));
        q_value = longint'($signed(word[31:16]));
        samples_received++;
        sum_i_received += i_value;
        sum_q_received += q_value;
        power_received += i_value * i_value + q_value * q_value;
        if (index < range_cells()) begin
          samples_stored++;
          sum_i_stored += i_value;
          sum_q_stored += q_value;
          power_stored += i_value * i_value + q_value * q_value;
        end
      end
    endfunction

    // A whole packet as the channel sees it
    function void packet(tb_pulse pulse);
      logic [31:0] distance;
      logic [ 3:0] flags;
      if (discard_next || !pulse.header) begin
        discard_next = 0;
        return;
      end
      distance = pulse.count - expected;
      if (have_count && distance != 0) begin
        if (distance <= gap_limit) begin
          gap_events++;
          gaps_seen++;
          gap_pulses += int'(distance);
          gap_first = expected;
          for (int i = 0; i < int'(distance); i++) store(expected + 32'(i), null, 4'b0001);
        end else if (distance < 32'h8000_0000) begin
          resyncs++;
          resyncs_seen++;
        end else if (-distance <= dup_window) begin
          duplicates++;
          return;
        end else begin
          resyncs++;
          resyncs_seen++;
        end
      end
      flags = 0;
      if (pulse.length < range_cells()) begin
        flags[1] = 1'b1;
        short_pulses++;
      end
      if (pulse.length > range_cells()) begin
        flags[2] = 1'b1;
        long_pulses++;
      end
      have_count = 1;
      expected   = pulse.count + 1;
      if (fits(pulse.count)) add_statistics(pulse);
      store(pulse.count, pulse, flags);
    endfunction

    function logic [31:0] cell_word(int slot, int index);
      tb_pulse pulse;
      pulse = slot_pulse[slot];
      if (pulse == null || index >= pulse.length) return 32'h0;
      return pulse.sample(index);
    endfunction
  endclass

endpackage
