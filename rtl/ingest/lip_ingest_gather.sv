// Four-pulse gather of one channel in the CS build. Every classified pulse or
// gap fill takes lane count mod 4 of the open group, and received samples go
// into the gather buffer one cell pair per word. The group is handed to the
// drain when lane 3 is decided, before a pulse that does not fit it, when
// ENABLE falls, and when it holds the last pulse of a pending job. A received
// lane-3 pulse is handed at its header, so the drain can follow its writes.
module lip_ingest_gather
  import lip_pkg::*;
  import lip_ingest_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input log2n_t                    log2_nr,
    input logic   [SLOT_INDEX_W-1:0] slot_mask,
    input logic   [            31:0] release_pt,

    input logic [QUEUE_DEPTH-1:0]       pend_valid,
    input logic [QUEUE_DEPTH-1:0][31:0] pend_last,

    input  logic  item_valid,
    output logic  item_ready,
    // The RD slot addresses of the item are not used here
    // verilator lint_off UNUSEDSIGNAL
    input  item_t item,
    // verilator lint_on UNUSEDSIGNAL

    output logic              buf_we,
    output logic [       1:0] buf_lane,
    output logic [LOG2_N-2:0] buf_cp,
    output logic [      63:0] buf_wdata,
    input  logic              buf_idle,
    input  logic              drain_busy,
    input  logic [LOG2_N-1:0] drain_cp,

    output logic   hand_valid,
    output group_t hand,

    output logic   [LOG2_N-1:0] follow_pairs,
    output logic                follow_end,
    output count_t              follow_len,
    output flags_t              follow_flags,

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

  localparam int CP_W = LOG2_N - 1;

  typedef enum logic [2:0] {
    GATHER_IDLE,
    GATHER_FILL_SETUP,
    GATHER_FILL_CHECK,
    GATHER_PULSE,
    GATHER_SAMPLES,
    GATHER_DROP
  } gather_state_t;

  gather_state_t state;
  count_t samples_per_pulse;

  // Open group
  logic open;
  logic close_pending;
  logic [31:0] open_base;
  logic [1:0] open_first;
  logic [1:0] open_lane;
  lanes_t open_written;
  lanes_t open_zero;
  count_t [LANES-1:0] open_length;
  flags_t [LANES-1:0] open_flags;
  logic pend_hit;

  // Pulse behind a gap fill
  logic [31:0] pending_count;
  logic pending_room;
  logic pending_last;
  logic [31:0] fill_count;
  logic [31:0] fill_left;
  logic [31:0] fill_ahead;

  // Pulse being received
  logic [1:0] cur_lane;
  logic cur_follow;
  count_t cur_length;
  flags_t cur_flags;
  logic [31:0] even_sample;

  // Decisions of this cycle
  logic take_item;
  logic start_try;
  logic start_go;
  logic start_wait;
  logic [31:0] start_count;
  logic start_room;
  logic start_last;
  logic start_resync;
  logic [1:0] start_lane;
  logic start_close;
  logic fill_go;
  logic fill_room;
  logic [1:0] fill_lane;
  logic fill_close;
  logic close_now;
  logic decide;
  logic [31:0] decide_count;
  logic decide_written;
  logic decide_zero;
  flags_t decide_flags;
  logic sample_written;
  logic sample_excess;
  logic sample_end;
  logic write_go;
  logic write_blocked;
  logic [CP_W-1:0] write_cp;
  logic [63:0] write_data;
  count_t end_length;
  flags_t end_flags;
  logic cut_close;
  logic close_request;

  assign samples_per_pulse = count_t'(1) << log2_nr;

  // Last pulse of a pending job inside the open group
  always_comb begin
    pend_hit = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (pend_valid[i] && pend_last[i][31:2] == open_base[31:2]
          && pend_last[i][1:0] >= open_first && pend_last[i][1:0] <= open_lane)
        pend_hit = 1'b1;
    end
  end

  // Pulse start, from a header or from behind a gap fill
  always_comb begin
    start_try = 1'b0;
    start_count = item.data;
    start_room = item.room;
    start_last = item.last;
    start_resync = item.header_class == CLASS_RESYNC;
    if (state == GATHER_PULSE) begin
      start_try = 1'b1;
      start_count = pending_count;
      start_room = pending_room;
      start_last = pending_last;
      start_resync = 1'b0;
    end else if (state == GATHER_IDLE && item_valid && item.kind == ITEM_HEADER
                 && (item.header_class == CLASS_WRITE || item.header_class == CLASS_RESYNC)) begin
      start_try = 1'b1;
    end
    start_lane = start_count[1:0];
  end

  assign start_close = open && (start_resync || start_count[31:2] != open_base[31:2]
      || start_lane <= open_lane);
  assign start_wait = start_room && start_lane == 2'd3 && !buf_idle;

  // Gap fill lane
  assign fill_lane = fill_count[1:0];
  assign fill_room = has_room(fill_ahead, slot_mask);
  assign fill_close = open && (fill_count[31:2] != open_base[31:2] || fill_lane <= open_lane);

  // Samples of a received pulse. A word is written on the odd cell, or on
  // an even last cell, and never in two cycles in a row. A cut after an even
  // cell writes that cell alone, because its word is still in the register.
  always_comb begin
    sample_written = 1'b0;
    sample_excess = 1'b0;
    sample_end = 1'b0;
    write_go = 1'b0;
    write_cp = CP_W'(cur_length >> 1);
    write_data = cur_length[0] ? {item.data, even_sample} : {32'd0, item.data};
    if (state == GATHER_SAMPLES && item_valid) begin
      if (item.kind == ITEM_SAMPLE) begin
        sample_written = cur_length < samples_per_pulse;
        sample_excess = !sample_written;
        sample_end = item.last;
        write_go = sample_written && (cur_length[0] || item.last);
      end else begin
        sample_end = 1'b1;
        write_go   = cur_length[0];
        write_data = {32'd0, even_sample};
      end
    end
  end

  assign write_blocked = write_go && (buf_we
      || (!cur_follow && drain_busy && !(drain_cp > LOG2_N'(write_cp))));

  always_comb begin
    end_length = cur_length + count_t'(sample_written);
    end_flags  = cur_flags;
    if (sample_excess) end_flags[SLOT_FLAG_TRUNCATED] = 1'b1;
    if (end_length < samples_per_pulse) end_flags[SLOT_FLAG_PADDED] = 1'b1;
  end

  // Control
  always_comb begin
    take_item = 1'b0;
    start_go  = 1'b0;
    fill_go   = 1'b0;
    close_now = 1'b0;
    cut_close = 1'b0;

    if (close_pending) begin
      close_now = buf_idle;
    end else begin
      case (state)
        GATHER_IDLE: begin
          if (open && pend_hit) begin
            take_item = 1'b0;
          end else if (start_try) begin
            start_go  = !start_close && !start_wait;
            take_item = start_go;
          end else if (item_valid) begin
            take_item = 1'b1;
            cut_close = item.kind == ITEM_CUT;
          end
        end
        GATHER_PULSE: start_go = !start_close && !start_wait;
        GATHER_FILL_CHECK: fill_go = !fill_close;
        GATHER_SAMPLES: begin
          take_item = item_valid && !write_blocked;
          cut_close = take_item && sample_end && item.kind == ITEM_CUT;
        end
        GATHER_DROP: begin
          take_item = item_valid;
          cut_close = item_valid && item.kind == ITEM_CUT;
        end
        default: ;
      endcase
    end
  end

  assign item_ready = take_item;

  // Lane decided this cycle
  always_comb begin
    decide = 1'b0;
    decide_count = start_count;
    decide_written = start_room;
    decide_zero = 1'b0;
    decide_flags = start_last ? flags_t'(1 << SLOT_FLAG_PADDED) : '0;
    if (start_go && !(start_room && start_lane == 2'd3)) begin
      decide = 1'b1;
    end else if (fill_go) begin
      decide = 1'b1;
      decide_count = fill_count;
      decide_written = fill_room;
      decide_zero = 1'b1;
      decide_flags = flags_t'(1 << SLOT_FLAG_ZERO_FILLED);
    end
  end

  // State
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= GATHER_IDLE;
    end else begin
      case (state)
        GATHER_IDLE: begin
          if (take_item && item.kind == ITEM_HEADER) begin
            if (item.header_class == CLASS_GAP) state <= GATHER_FILL_SETUP;
            else if (item.header_class == CLASS_DUPLICATE && !item.last) state <= GATHER_DROP;
          end
        end
        GATHER_FILL_SETUP: state <= GATHER_FILL_CHECK;
        GATHER_FILL_CHECK: begin
          if (fill_go) state <= (fill_left == 32'd1) ? GATHER_PULSE : GATHER_FILL_SETUP;
        end
        GATHER_SAMPLES: begin
          if (take_item && sample_end) state <= GATHER_IDLE;
        end
        GATHER_DROP: begin
          if (take_item && (item.last || item.kind == ITEM_CUT)) state <= GATHER_IDLE;
        end
        default: ;
      endcase

      if (start_go) begin
        if (start_last) state <= GATHER_IDLE;
        else state <= start_room ? GATHER_SAMPLES : GATHER_DROP;
      end
    end
  end

  // Pulse behind a gap, and the fill counts
  always_ff @(posedge clk) begin
    if (state == GATHER_IDLE && take_item && item.kind == ITEM_HEADER
        && item.header_class == CLASS_GAP) begin
      pending_count <= item.data;
      pending_room <= item.room;
      pending_last <= item.last;
      fill_count <= item.expect_count;
      fill_left <= item.gap;
    end else if (fill_go) begin
      fill_count <= fill_count + 32'd1;
      fill_left  <= fill_left - 32'd1;
    end
    if (state == GATHER_FILL_SETUP) fill_ahead <= fill_count - release_pt;
  end

  // Open group
  assign close_request = !close_pending && open && ((state == GATHER_IDLE && pend_hit)
      || (start_try && start_close) || (state == GATHER_FILL_CHECK && fill_close) || cut_close);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      close_pending <= 1'b0;
    end else if (close_now) begin
      open <= 1'b0;
      close_pending <= 1'b0;
    end else if (decide) begin
      open <= 1'b1;
      close_pending <= decide_count[1:0] == 2'd3;
    end else if (start_go) begin
      open <= 1'b0;
    end else if (close_request) begin
      close_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      open_base <= {decide_count[31:2], 2'b00};
      open_lane <= decide_count[1:0];
      if (!open) begin
        open_first   <= decide_count[1:0];
        open_written <= '0;
        open_zero    <= '0;
      end
      open_written[decide_count[1:0]] <= decide_written;
      open_zero[decide_count[1:0]] <= decide_zero;
      open_length[decide_count[1:0]] <= '0;
      open_flags[decide_count[1:0]] <= decide_flags;
    end else if (state == GATHER_SAMPLES && take_item && sample_end && !cur_follow) begin
      open_length[cur_lane] <= end_length;
      open_flags[cur_lane]  <= end_flags;
    end
  end

  // Hand-over. A lane-3 pulse goes with its group at the header and the drain
  // takes its length and flags from the follow outputs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hand_valid <= 1'b0;
    end else begin
      hand_valid <= close_now && open || start_go && start_room && start_lane == 2'd3;
    end
  end

  always_ff @(posedge clk) begin
    if (close_now || start_go) begin
      hand.base <= open_base;
      hand.top_lane <= open_lane;
      hand.written <= open ? open_written : '0;
      hand.zero <= open_zero;
      hand.follow <= 1'b0;
      hand.length <= open_length;
      hand.flags <= open_flags;
      if (start_go) begin
        hand.base <= {start_count[31:2], 2'b00};
        hand.top_lane <= 2'd3;
        hand.written[3] <= 1'b1;
        hand.zero[3] <= 1'b0;
        hand.follow <= 1'b1;
      end
    end
  end

  // Received pulse
  always_ff @(posedge clk) begin
    if (start_go) begin
      cur_lane   <= start_lane;
      cur_length <= '0;
      cur_flags  <= decide_flags;
    end else if (state == GATHER_SAMPLES && take_item) begin
      if (sample_written) cur_length <= cur_length + count_t'(1);
      if (sample_excess) cur_flags[SLOT_FLAG_TRUNCATED] <= 1'b1;
      if (sample_end) cur_flags <= end_flags;
      if (sample_written && !cur_length[0]) even_sample <= item.data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_follow   <= 1'b0;
      follow_end   <= 1'b0;
      follow_pairs <= '0;
    end else begin
      if (start_go) begin
        cur_follow <= start_room && start_lane == 2'd3;
        if (start_room && start_lane == 2'd3) begin
          follow_end   <= start_last;
          follow_pairs <= '0;
        end
      end else if (state == GATHER_SAMPLES && take_item) begin
        if (write_go && cur_follow) follow_pairs <= follow_pairs + LOG2_N'(1);
        if (sample_end && cur_follow) follow_end <= 1'b1;
      end
    end
  end

  // Length and flags of the followed pulse stay until the next one starts,
  // because the drain may still be busy with it while the next pulse arrives
  always_ff @(posedge clk) begin
    if (start_go && start_room && start_lane == 2'd3) begin
      follow_len   <= '0;
      follow_flags <= decide_flags;
    end else if (state == GATHER_SAMPLES && take_item && cur_follow) begin
      if (sample_written) follow_len <= cur_length + count_t'(1);
      if (sample_excess) follow_flags[SLOT_FLAG_TRUNCATED] <= 1'b1;
      if (sample_end) follow_flags <= end_flags;
    end
  end

  // Buffer write request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_we <= 1'b0;
    end else begin
      buf_we <= state == GATHER_SAMPLES && take_item && write_go;
    end
  end

  always_ff @(posedge clk) begin
    if (write_go) begin
      buf_lane  <= cur_lane;
      buf_cp    <= write_cp;
      buf_wdata <= write_data;
    end
  end

  // Counters
  logic received;

  assign received = state == GATHER_SAMPLES && take_item;

  lip_ingest_count u_count (
      .clk(clk),
      .rst_n(rst_n),
      .header(state == GATHER_IDLE && take_item && item.kind == ITEM_HEADER),
      .header_class(item.header_class),
      .header_gap(item.gap),
      .header_expect(item.expect_count),
      .pulse(start_go && start_room),
      .overflow(start_go && !start_room || fill_go && !fill_room),
      .short_pulse(start_go && start_room && start_last ||
                   received && sample_end && end_length < samples_per_pulse),
      .long_pulse(received && sample_excess && !cur_flags[SLOT_FLAG_TRUNCATED]),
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
      .valid(state == GATHER_SAMPLES && take_item && sample_written),
      .sample(item.data),
      .samples(samples),
      .sum_i(sum_i),
      .sum_q(sum_q),
      .power(power)
  );

endmodule
