// Slot filler of one channel. It acts on each classified header, writes the
// zero slots of a gap, packs samples eight to a beat, pads short pulses and
// cuts long ones. Beats leave with their burst descriptor, and every pulse
// ends with one record (written or dropped) for the status writer. Each
// header brings its ring geometry, which stays with its pulse and its fills.
module lip_ingest_slot
  import lip_pkg::*;
  import lip_ingest_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] release_pt,

    input  logic           item_valid,
    output logic           item_ready,
    input  item_t          item,
    input  ring_geometry_t item_geometry,

    output logic   beat_valid,
    input  logic   beat_ready,
    output beat_t  beat_data,
    output logic   burst_valid,
    input  logic   burst_ready,
    output burst_t burst,

    output logic    record_valid,
    input  logic    record_ready,
    output record_t record,

    output logic [63:0] pulses,
    output logic [63:0] samples,
    output logic [31:0] gap_events,
    output logic [31:0] gap_pulses,
    output logic [31:0] first_missing,
    output logic [31:0] duplicates,
    output logic [31:0] resyncs,
    output logic [31:0] short_pulses,
    output logic [31:0] long_pulses,
    output logic [31:0] overflows,
    output logic [63:0] sum_i,
    output logic [63:0] sum_q,
    output logic [63:0] power,
    output logic        evt_gap,
    output logic        evt_resync,
    output logic        evt_overflow
);

  localparam int COUNT_W = LOG2_N + 1;
  localparam int BEAT_INDEX_W = LOG2_N - 3;
  localparam int LANE_W = $clog2(SAMPLES_PER_BEAT);

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_FILL_SETUP,
    SLOT_FILL_CHECK,
    SLOT_FILL_ZERO,
    SLOT_PULSE,
    SLOT_SAMPLES,
    SLOT_PAD,
    SLOT_DROP
  } slot_state_t;

  slot_state_t state;
  ring_geometry_t geometry;
  logic [COUNT_W-1:0] samples_per_pulse;
  logic [BEAT_INDEX_W-1:0] last_beat;

  // Pulse waiting behind a gap fill
  logic [31:0] pending_count;
  logic pending_room;
  logic pending_last;
  addr_t pending_slot_addr;
  addr_t pending_status_addr;

  // Gap fill
  logic [31:0] fill_count;
  logic [31:0] fill_left;
  logic [31:0] fill_ahead;
  logic [SLOT_OFFSET_W-1:0] fill_slot_offset;
  logic [SLOT_INDEX_W+2:0] fill_status_offset;

  // Slot being written
  logic [31:0] slot_count;
  addr_t slot_status_addr;
  flags_t slot_flags;
  addr_t next_addr;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [COUNT_W-1:0] sample_index;
  logic [SAMPLES_PER_BEAT-1:0][31:0] pack;

  // Output registers
  logic out_valid;
  beat_t out_data;
  addr_t out_addr;
  logic out_slot_last;
  logic out_take;
  logic beat_free;
  logic record_free;
  logic burst_end;
  axi_len_t burst_len;
  addr_t burst_addr;

  // Decisions of this cycle
  logic take_item;
  logic start_pulse;
  logic start_room;
  logic start_last;
  logic [31:0] start_count;
  addr_t start_slot_addr;
  addr_t start_status_addr;
  logic load_beat;
  logic [SAMPLES_PER_BEAT-1:0][31:0] load_data;
  logic load_slot_last;
  logic push_record;
  record_t push_data;
  logic sample_written;
  logic sample_excess;
  logic sample_end;
  logic fill_advance;
  logic [COUNT_W-1:0] sample_next;
  logic [LANE_W-1:0] lane;

  assign samples_per_pulse = COUNT_W'(1) << geometry.log2_nr;
  assign last_beat = BEAT_INDEX_W'((samples_per_pulse >> 3) - COUNT_W'(1));
  assign beat_free = !out_valid || out_take;
  assign record_free = !record_valid || record_ready;
  assign lane = sample_index[LANE_W-1:0];
  assign sample_next = sample_index + COUNT_W'(1);

  // Control
  always_comb begin
    take_item = 1'b0;
    start_pulse = 1'b0;
    start_room = item.room;
    start_last = item.last;
    start_count = item.data;
    start_slot_addr = item.slot_addr;
    start_status_addr = item.status_addr;
    load_beat = 1'b0;
    load_data = pack;
    load_slot_last = beat_index == last_beat;
    push_record = 1'b0;
    push_data = '{
        dropped: 1'b0,
        count: slot_count,
        flags: slot_flags,
        status_addr: slot_status_addr
    };
    sample_written = 1'b0;
    sample_excess = 1'b0;
    sample_end = 1'b0;
    fill_advance = 1'b0;

    case (state)
      SLOT_IDLE: begin
        if (item_valid && item.kind == ITEM_HEADER) begin
          case (item.header_class)
            CLASS_DUPLICATE, CLASS_GAP: take_item = 1'b1;
            default: begin
              start_pulse = start_room || record_free;
              take_item   = start_pulse;
            end
          endcase
        end else begin
          take_item = item_valid;
        end
      end

      SLOT_PULSE: begin
        start_room = pending_room;
        start_last = pending_last;
        start_count = pending_count;
        start_slot_addr = pending_slot_addr;
        start_status_addr = pending_status_addr;
        start_pulse = start_room || record_free;
      end

      SLOT_FILL_CHECK: begin
        if (!has_room(fill_ahead, geometry.slot_mask) && record_free) begin
          push_record = 1'b1;
          push_data.dropped = 1'b1;
          push_data.count = fill_count;
          fill_advance = 1'b1;
        end
      end

      SLOT_FILL_ZERO: begin
        if (beat_free && (!load_slot_last || record_free)) begin
          load_beat = 1'b1;
          load_data = '0;
          push_record = load_slot_last;
          fill_advance = load_slot_last;
        end
      end

      SLOT_SAMPLES: begin
        if (item.kind == ITEM_SAMPLE) begin
          sample_written = sample_index < samples_per_pulse;
          sample_excess = !sample_written;
          sample_end = item.last;
          load_beat = sample_written && (lane == LANE_W'(SAMPLES_PER_BEAT - 1));
          load_data[lane] = item.data;
        end else begin
          sample_end = 1'b1;
        end
        push_record = sample_end
            && !((sample_written ? sample_next : sample_index) < samples_per_pulse);
        if (sample_excess) push_data.flags[SLOT_FLAG_TRUNCATED] = 1'b1;
        take_item = item_valid && (!load_beat || beat_free) && (!push_record || record_free);
        if (!take_item) begin
          load_beat = 1'b0;
          push_record = 1'b0;
          sample_written = 1'b0;
          sample_excess = 1'b0;
          sample_end = 1'b0;
        end
      end

      SLOT_PAD: begin
        if (beat_free && (!load_slot_last || record_free)) begin
          load_beat   = 1'b1;
          push_record = load_slot_last;
        end
      end

      SLOT_DROP: take_item = item_valid;

      default: ;
    endcase

    if (start_pulse && !start_room) begin
      push_record = 1'b1;
      push_data.dropped = 1'b1;
      push_data.count = start_count;
    end
  end

  assign item_ready = take_item;

  // State
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SLOT_IDLE;
    end else begin
      case (state)
        SLOT_IDLE: begin
          if (take_item && item.kind == ITEM_HEADER) begin
            if (item.header_class == CLASS_GAP) state <= SLOT_FILL_SETUP;
            else if (item.header_class == CLASS_DUPLICATE)
              state <= item.last ? SLOT_IDLE : SLOT_DROP;
          end
        end
        SLOT_FILL_SETUP: state <= SLOT_FILL_CHECK;
        SLOT_FILL_CHECK: begin
          if (has_room(fill_ahead, geometry.slot_mask)) state <= SLOT_FILL_ZERO;
        end
        SLOT_SAMPLES: begin
          if (sample_end) state <= push_record ? SLOT_IDLE : SLOT_PAD;
        end
        SLOT_PAD: begin
          if (push_record) state <= SLOT_IDLE;
        end
        SLOT_DROP: begin
          if (take_item && (item.last || item.kind == ITEM_CUT)) state <= SLOT_IDLE;
        end
        default: ;
      endcase

      if (fill_advance) state <= (fill_left == 32'd1) ? SLOT_PULSE : SLOT_FILL_SETUP;

      if (start_pulse) begin
        if (!start_room) state <= start_last ? SLOT_IDLE : SLOT_DROP;
        else state <= start_last ? SLOT_PAD : SLOT_SAMPLES;
      end
    end
  end

  // Geometry of the header's pulse and of its gap fills
  always_ff @(posedge clk) begin
    if (state == SLOT_IDLE && take_item && item.kind == ITEM_HEADER) geometry <= item_geometry;
  end

  // Pulse behind a gap
  always_ff @(posedge clk) begin
    if (state == SLOT_IDLE && take_item && item.kind == ITEM_HEADER
        && item.header_class == CLASS_GAP) begin
      pending_count <= item.data;
      pending_room <= item.room;
      pending_last <= item.last;
      pending_slot_addr <= item.slot_addr;
      pending_status_addr <= item.status_addr;
      fill_count <= item.expect_count;
      fill_left <= item.gap;
    end else if (fill_advance) begin
      fill_count <= fill_count + 32'd1;
      fill_left  <= fill_left - 32'd1;
    end
  end

  // Gap slot address and room, over two cycles
  always_ff @(posedge clk) begin
    if (state == SLOT_FILL_SETUP) begin
      fill_ahead <= fill_count - release_pt;
      fill_slot_offset <= slot_offset(fill_count[SLOT_INDEX_W-1:0], geometry.slot_mask,
                                      geometry.log2_nr);
      fill_status_offset <= status_offset(fill_count[SLOT_INDEX_W-1:0], geometry.slot_mask);
    end
  end

  // Slot position
  always_ff @(posedge clk) begin
    if (start_pulse) begin
      slot_count <= start_count;
      slot_status_addr <= start_status_addr;
      slot_flags <= start_last ? flags_t'(1 << SLOT_FLAG_PADDED) : '0;
      next_addr <= start_slot_addr;
      beat_index <= '0;
      sample_index <= '0;
    end else if (state == SLOT_FILL_CHECK) begin
      slot_count <= fill_count;
      slot_status_addr <= area_start(geometry.status_base) + AXI_ADDR_W'(fill_status_offset);
      slot_flags <= flags_t'(1 << SLOT_FLAG_ZERO_FILLED);
      next_addr <= area_start(geometry.ring_base) + AXI_ADDR_W'(fill_slot_offset);
      beat_index <= '0;
    end else begin
      if (load_beat) begin
        next_addr  <= next_addr + AXI_ADDR_W'(BEAT_BYTES);
        beat_index <= beat_index + BEAT_INDEX_W'(1);
      end
      if (sample_written) sample_index <= sample_next;
      if (sample_excess) slot_flags[SLOT_FLAG_TRUNCATED] <= 1'b1;
      if (sample_end && !push_record) slot_flags[SLOT_FLAG_PADDED] <= 1'b1;
    end
  end

  // Pack register, cleared behind every beat so padding reads zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack <= '0;
    end else if (load_beat) begin
      pack <= '0;
    end else if (sample_written) begin
      pack[lane] <= item.data;
    end
  end

  // Beat output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (beat_free) begin
      out_valid <= load_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (load_beat) begin
      out_data <= load_data;
      out_addr <= next_addr;
      out_slot_last <= load_slot_last;
    end
  end

  // Bursts end at the slot end and before every 4 KB boundary
  assign burst_end = out_slot_last || (out_addr[11:5] == '1);
  assign out_take = out_valid && beat_ready && (!burst_end || burst_ready);
  assign beat_valid = out_valid && (!burst_end || burst_ready);
  assign beat_data = out_data;
  assign burst_valid = out_valid && burst_end && beat_ready;
  assign burst = '{
          addr: (burst_len == '0) ? out_addr : burst_addr,
          len: burst_len,
          slot_last: out_slot_last
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_len <= '0;
    end else if (out_take) begin
      burst_len <= burst_end ? '0 : burst_len + axi_len_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (out_take && burst_len == '0) burst_addr <= out_addr;
  end

  // Record output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else if (record_free) begin
      record_valid <= push_record;
    end
  end

  always_ff @(posedge clk) begin
    if (push_record && record_free) record <= push_data;
  end

  // Counters
  lip_ingest_count u_count (
      .clk(clk),
      .rst_n(rst_n),
      .header(state == SLOT_IDLE && take_item && item.kind == ITEM_HEADER),
      .header_class(item.header_class),
      .header_gap(item.gap),
      .header_expect(item.expect_count),
      .pulse(start_pulse && start_room),
      .overflow(push_record && push_data.dropped),
      .short_pulse(start_pulse && start_room && start_last || sample_end && !push_record),
      .long_pulse(sample_excess && !slot_flags[SLOT_FLAG_TRUNCATED]),
      .pulses(pulses),
      .gap_events(gap_events),
      .gap_pulses(gap_pulses),
      .first_missing(first_missing),
      .duplicates(duplicates),
      .resyncs(resyncs),
      .short_pulses(short_pulses),
      .long_pulses(long_pulses),
      .overflows(overflows),
      .evt_gap(evt_gap),
      .evt_resync(evt_resync),
      .evt_overflow(evt_overflow)
  );

  lip_ingest_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sample_written),
      .sample(item.data),
      .samples(samples),
      .sum_i(sum_i),
      .sum_q(sum_q),
      .power(power)
  );

endmodule
