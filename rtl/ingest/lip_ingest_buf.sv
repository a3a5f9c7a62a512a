// Gather buffer of one channel in the CS build, and the drain that writes a
// group out. Each lane is a one-port RAM of one word per cell pair. The drain
// reads all four lanes at one cell pair at most every other cycle and turns
// the words into a block beat with strobes for the written lanes. A read is
// decided one cycle before it reaches the RAMs, so their enables come from a
// register, and a write that meets a read waits one cycle in a holding
// register.
module lip_ingest_buf
  import lip_pkg::*;
  import lip_ingest_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic              we,
    input logic [       1:0] lane,
    input logic [LOG2_N-2:0] cp,
    input logic [      63:0] wdata,

    input  logic                hand_valid,
    input  group_t              hand,
    input  ring_geometry_t      hand_geometry,
    input  logic   [LOG2_N-1:0] follow_pairs,
    input  logic                follow_end,
    input  count_t              follow_len,
    input  flags_t              follow_flags,
    output logic                idle,
    output logic                drain_busy,
    output logic   [LOG2_N-1:0] drain_cp,

    output logic        beat_valid,
    input  logic        beat_ready,
    output block_beat_t beat,

    output logic          record_valid,
    input  logic          record_ready,
    output group_record_t record
);

  localparam int CP_W = LOG2_N - 1;
  localparam int WORDS = 1 << CP_W;
  localparam int BEAT_DEPTH = 4;
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_WALK,
    DRAIN_RECORD
  } drain_state_t;

  drain_state_t state;
  group_t group;
  log2n_t log2_nr;
  logic [SLOT_INDEX_W-1:0] slot_mask;
  logic [SLOT_INDEX_W:0] slot_count;
  area_base_t status_base;
  logic [LOG2_N-1:0] pair_count;
  logic [LOG2_N-1:0] last_cp;
  addr_t block_addr;
  addr_t row_bytes;
  count_t [LANES-1:0] length;
  flags_t [LANES-1:0] flags;
  logic follow_done;
  logic pair_ready;

  // Reads
  logic read_go;
  logic read_q;
  logic [CP_W-1:0] read_cp;
  addr_t read_addr;
  logic read_last;
  logic [RAM_RD_LAT-1:0] land_valid;
  logic [RAM_RD_LAT-1:0][CP_W-1:0] land_cp;
  addr_t [RAM_RD_LAT-1:0] land_addr;
  logic [RAM_RD_LAT-1:0] land_last;
  logic [1:0] in_flight;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic [LANES-1:0][63:0] rdata;

  // Held write
  logic held_valid;
  logic [1:0] held_lane;
  logic [CP_W-1:0] held_cp;
  logic [63:0] held_data;

  // Beat built from the landed words
  block_beat_t beat_in;
  // Beat FIFO room is reserved before each read
  // verilator lint_off UNUSEDSIGNAL
  logic beat_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // A cell-pair row has 8 bytes a slot, and the slot count is the bit above
  // the mask
  assign last_cp   = (LOG2_N'(1) << (log2_nr - log2n_t'(1))) - LOG2_N'(1);
  assign slot_count = {slot_mask, 1'b1} & ~{1'b0, slot_mask};
  assign row_bytes = addr_t'(slot_count) << 3;
  // A followed pulse is done once it has ended and its last write has gone
  // into the RAM. This stays set, because writes of the next group follow.
  always_ff @(posedge clk) begin
    if (!rst_n || hand_valid) begin
      follow_done <= 1'b0;
    end else if (follow_end && !we && !held_valid) begin
      follow_done <= 1'b1;
    end
  end
  assign pair_ready = !group.follow || follow_done || (pair_count + LOG2_N'(1) < follow_pairs);
  assign idle = state == DRAIN_IDLE && !hand_valid && !we && !held_valid && !read_q
      && land_valid == '0;
  assign drain_busy = state == DRAIN_WALK;
  assign drain_cp = pair_count;

  // Lane 3 of a followed pulse is still growing
  always_comb begin
    length = group.length;
    flags  = group.flags;
    if (group.follow) begin
      length[3] = follow_len;
      flags[3]  = follow_flags;
    end
  end

  // Walk
  assign read_go = state == DRAIN_WALK && !read_q && pair_ready
      && (32'(beat_count) + 32'(in_flight) < BEAT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= DRAIN_IDLE;
      read_q <= 1'b0;
    end else begin
      read_q <= read_go;
      case (state)
        DRAIN_IDLE: begin
          if (hand_valid) state <= (hand.written == '0) ? DRAIN_RECORD : DRAIN_WALK;
        end
        DRAIN_WALK: begin
          if (read_go && pair_count == last_cp) state <= DRAIN_RECORD;
        end
        default: begin
          if (record_ready) state <= DRAIN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_cp   <= CP_W'(pair_count);
      read_addr <= block_addr;
      read_last <= pair_count == last_cp;
    end
  end

  always_ff @(posedge clk) begin
    if (state == DRAIN_IDLE && hand_valid) begin
      group <= hand;
      log2_nr <= hand_geometry.log2_nr;
      slot_mask <= hand_geometry.slot_mask;
      status_base <= hand_geometry.status_base;
      pair_count <= '0;
      block_addr <= area_start(hand_geometry.ring_base)
          + addr_t'({hand.base[SLOT_INDEX_W-1:0] & hand_geometry.slot_mask, 3'b000});
    end else if (read_go) begin
      pair_count <= pair_count + LOG2_N'(1);
      block_addr <= block_addr + row_bytes;
    end
  end

  assign record_valid = state == DRAIN_RECORD;
  assign record = '{
          base: group.base,
          last_count: group.base + 32'(group.top_lane),
          written: group.written,
          flags: flags,
          status_addr:
          area_start(status_base) + addr_t'({group.base[SLOT_INDEX_W-1:0] & slot_mask, 3'b000})
      };

  // Lane RAMs. A held write goes in the cycle after the read that stopped
  // it, when neither a read nor a new write can come.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= we && read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (we && read_q) begin
      held_lane <= lane;
      held_cp   <= cp;
      held_data <= wdata;
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    logic lane_we;
    logic [CP_W-1:0] lane_addr;
    logic [63:0] lane_wdata;

    always_comb begin
      lane_we = 1'b0;
      lane_addr = read_cp;
      lane_wdata = wdata;
      if (!read_q) begin
        if (held_valid && held_lane == 2'(b)) begin
          lane_we = 1'b1;
          lane_addr = held_cp;
          lane_wdata = held_data;
        end else if (we && lane == 2'(b)) begin
          lane_we   = 1'b1;
          lane_addr = cp;
        end
      end
    end

    lip_ram_sp #(
        .WIDTH(64),
        .DEPTH(WORDS)
    ) u_ram (
        .clk(clk),
        .en(read_q || lane_we),
        .we(lane_we),
        .addr(lane_addr),
        .wdata(lane_wdata),
        .rdata(rdata[b])
    );
  end

  // Reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid <= '0;
    end else begin
      land_valid <= {land_valid[RAM_RD_LAT-2:0], read_q};
    end
  end

  always_ff @(posedge clk) begin
    land_cp   <= {land_cp[RAM_RD_LAT-2:0], read_cp};
    land_addr <= {land_addr[RAM_RD_LAT-2:0], read_addr};
    land_last <= {land_last[RAM_RD_LAT-2:0], read_last};
  end

  assign in_flight = 2'(read_q) + 2'(land_valid[0]) + 2'(land_valid[1]);

  // Block beat: zero fills and cells past a lane's length read as zero
  always_comb begin
    beat_in.addr = land_addr[RAM_RD_LAT-1];
    beat_in.group_last = land_last[RAM_RD_LAT-1];
    beat_in.data = '0;
    beat_in.strb = '0;
    for (int b = 0; b < LANES; b++) begin
      for (int a = 0; a < 2; a++) begin
        if (!group.zero[b] && count_t'({land_cp[RAM_RD_LAT-1], a[0]}) < length[b])
          beat_in.data[64*b+32*a+:32] = rdata[b][32*a+:32];
      end
      if (group.written[b]) beat_in.strb[LANE_BYTES*b+:LANE_BYTES] = '1;
    end
  end

  lip_fifo #(
      .WIDTH($bits(block_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(land_valid[RAM_RD_LAT-1]),
      .in_ready(beat_in_ready),
      .in_data(beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat),
      .count(beat_count)
  );

endmodule
