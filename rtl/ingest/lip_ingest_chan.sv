// One digitizer channel of lip_ingest: framing, slot filling and writing
module lip_ingest_chan
  import lip_pkg::*;
  import lip_ingest_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input ingest_cfg_t cfg,
    input logic [31:0] release_pt,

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
  logic beat_valid;
  logic beat_ready;
  beat_t beat_data;
  logic burst_valid;
  logic burst_ready;
  burst_t burst;
  logic record_valid;
  logic record_ready;
  record_t record;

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
      .ring_base(cfg_q.ring_base),
      .status_base(cfg_q.status_base),
      .gap_limit(cfg_q.gap_limit),
      .dup_window(cfg_q.dup_window),
      .release_pt(release_q),
      .tvalid(axis.tvalid),
      .tready(axis.tready),
      .tdata(axis.tdata),
      .tlast(axis.tlast),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item(item)
  );

  lip_ingest_slot #(
      .LOG2_N(LOG2_N)
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .log2_nr(cfg_q.log2_nr),
      .slot_mask(slot_mask),
      .ring_base(cfg_q.ring_base),
      .status_base(cfg_q.status_base),
      .release_pt(release_q),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item(item),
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

endmodule
