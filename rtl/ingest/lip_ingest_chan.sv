// One digitizer channel of lip_ingest: framing, then slot filling and
// writing in the RD build, or the four-pulse gather in the CS build
module lip_ingest_chan
  import lip_pkg::*;
  import lip_ingest_pkg::*;
#(
    parameter int BUILD   = BUILD_RD,
    parameter int LOG2_N  = LOG2_N_MAX,
    parameter bit CHANNEL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input ingest_cfg_t cfg,
    input logic [31:0] release_pt,

    // Pending jobs, used by the CS gather only
    // verilator lint_off UNUSEDSIGNAL
    input logic [QUEUE_DEPTH-1:0]       pend_valid,
    input logic [QUEUE_DEPTH-1:0]       pend_channel,
    input logic [QUEUE_DEPTH-1:0][31:0] pend_last,
    // verilator lint_on UNUSEDSIGNAL

    lip_axis_if.slv axis,
    lip_wr_if.src   wr,

    output ingest_stat_t stat,
    output ingest_evt_t  evt
);

  ingest_cfg_t cfg_q;
  logic [31:0] release_q;
  logic [SLOT_INDEX_W-1:0] slot_mask;

  logic item_valid;
  logic item_ready;
  item_t item;
  ring_geometry_t item_geometry;

  // Configuration and release point, registered before they fan out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
      release_q <= '0;
    end else begin
      cfg_q <= cfg;
      release_q <= release_pt;
    end
  end

  assign slot_mask = ~({SLOT_INDEX_W{1'b1}} << cfg_q.log2_slots);

  lip_ingest_hdr u_hdr (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg_q.enable),
      .log2_nr(cfg_q.log2_nr),
      .slot_mask(slot_mask),
      .ring_base(cfg_q.ring_base[AXI_ADDR_W-1:BASE_ALIGN_W]),
      .status_base(cfg_q.status_base[AXI_ADDR_W-1:BASE_ALIGN_W]),
      .gap_limit(cfg_q.gap_limit),
      .dup_window(cfg_q.dup_window),
      .release_pt(release_q),
      .tvalid(axis.tvalid),
      .tready(axis.tready),
      .tdata(axis.tdata),
      .tlast(axis.tlast),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item(item),
      .header_geometry(item_geometry)
  );

  if (BUILD == BUILD_CS) begin : g_cs

    logic [QUEUE_DEPTH-1:0] pend_mine;
    logic [QUEUE_DEPTH-1:0][31:0] pend_last_q;
    logic buf_we;
    logic [1:0] buf_lane;
    logic [LOG2_N-2:0] buf_cp;
    logic [63:0] buf_wdata;
    logic buf_idle;
    logic drain_busy;
    logic [LOG2_N-1:0] drain_cp;
    logic hand_valid;
    group_t hand;
    ring_geometry_t hand_geometry;
    logic [LOG2_N-1:0] follow_pairs;
    logic follow_end;
    count_t follow_len;
    flags_t follow_flags;
    logic block_valid;
    logic block_ready;
    block_beat_t block;
    logic group_valid;
    logic group_ready;
    group_record_t group_record;

    // Pending jobs of this channel, registered on entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pend_mine <= '0;
      end else begin
        pend_mine <= pend_valid & ~(pend_channel ^{QUEUE_DEPTH{CHANNEL}});
      end
    end

    always_ff @(posedge clk) pend_last_q <= pend_last;

    lip_ingest_gather #(
        .LOG2_N(LOG2_N)
    ) u_gather (
        .clk(clk),
        .rst_n(rst_n),
        .release_pt(release_q),
        .pend_valid(pend_mine),
        .pend_last(pend_last_q),
        .item_valid(item_valid),
        .item_ready(item_ready),
        .item(item),
        .item_geometry(item_geometry),
        .buf_we(buf_we),
        .buf_lane(buf_lane),
        .buf_cp(buf_cp),
        .buf_wdata(buf_wdata),
        .buf_idle(buf_idle),
        .drain_busy(drain_busy),
        .drain_cp(drain_cp),
        .hand_valid(hand_valid),
        .hand(hand),
        .hand_geometry(hand_geometry),
        .follow_pairs(follow_pairs),
        .follow_end(follow_end),
        .follow_len(follow_len),
        .follow_flags(follow_flags),
        .pulses(stat.pulses),
        .samples(stat.samples),
        .gap_events(stat.gap_events),
        .gap_pulses(stat.gap_pulses),
        .first_missing(stat.first_missing),
        .duplicates(stat.duplicates),
        .resyncs(stat.resyncs),
        .short_pulses(stat.short_pulses),
        .long_pulses(stat.long_pulses),
        .overflows(stat.overflows),
        .sum_i(stat.sum_i),
        .sum_q(stat.sum_q),
        .power(stat.power),
        .evt_gap(evt.gap),
        .evt_resync(evt.resync),
        .evt_overflow(evt.overflow)
    );

    lip_ingest_buf #(
        .LOG2_N(LOG2_N)
    ) u_buf (
        .clk(clk),
        .rst_n(rst_n),
        .we(buf_we),
        .lane(buf_lane),
        .cp(buf_cp),
        .wdata(buf_wdata),
        .hand_valid(hand_valid),
        .hand(hand),
        .hand_geometry(hand_geometry),
        .follow_pairs(follow_pairs),
        .follow_end(follow_end),
        .follow_len(follow_len),
        .follow_flags(follow_flags),
        .idle(buf_idle),
        .drain_busy(drain_busy),
        .drain_cp(drain_cp),
        .beat_valid(block_valid),
        .beat_ready(block_ready),
        .beat(block),
        .record_valid(group_valid),
        .record_ready(group_ready),
        .record(group_record)
    );

    lip_ingest_cs_wr u_wr (
        .clk(clk),
        .rst_n(rst_n),
        .beat_valid(block_valid),
        .beat_ready(block_ready),
        .beat(block),
        .record_in_valid(group_valid),
        .record_in_ready(group_ready),
        .record_in(group_record),
        .wr(wr),
        .done_valid(stat.last_valid),
        .done_count(stat.last_count),
        .write_errors(stat.write_errors),
        .evt_write_error(evt.write_error)
    );

  end else begin : g_rd

    logic beat_valid;
    logic beat_ready;
    beat_t beat_data;
    logic burst_valid;
    logic burst_ready;
    burst_t burst;
    logic record_valid;
    logic record_ready;
    record_t record;

    lip_ingest_slot #(
        .LOG2_N(LOG2_N)
    ) u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .release_pt(release_q),
        .item_valid(item_valid),
        .item_ready(item_ready),
        .item(item),
        .item_geometry(item_geometry),
        .beat_valid(beat_valid),
        .beat_ready(beat_ready),
        .beat_data(beat_data),
        .burst_valid(burst_valid),
        .burst_ready(burst_ready),
        .burst(burst),
        .record_valid(record_valid),
        .record_ready(record_ready),
        .record(record),
        .pulses(stat.pulses),
        .samples(stat.samples),
        .gap_events(stat.gap_events),
        .gap_pulses(stat.gap_pulses),
        .first_missing(stat.first_missing),
        .duplicates(stat.duplicates),
        .resyncs(stat.resyncs),
        .short_pulses(stat.short_pulses),
        .long_pulses(stat.long_pulses),
        .overflows(stat.overflows),
        .sum_i(stat.sum_i),
        .sum_q(stat.sum_q),
        .power(stat.power),
        .evt_gap(evt.gap),
        .evt_resync(evt.resync),
        .evt_overflow(evt.overflow)
    );

    lip_ingest_wr u_wr (
        .clk(clk),
        .rst_n(rst_n),
        .beat_valid(beat_valid),
        .beat_ready(beat_ready),
        .beat_data(beat_data),
        .burst_valid(burst_valid),
        .burst_ready(burst_ready),
        .burst(burst),
        .record_valid(record_valid),
        .record_ready(record_ready),
        .record(record),
        .wr(wr),
        .done_valid(stat.last_valid),
        .done_count(stat.last_count),
        .write_errors(stat.write_errors),
        .evt_write_error(evt.write_error)
    );

  end

endmodule
