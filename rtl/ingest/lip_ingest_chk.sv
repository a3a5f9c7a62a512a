`ifndef SYNTHESIS
// Stream and counter rules of one ingest channel
module lip_ingest_chk
  import lip_pkg::*;
  import lip_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic        tlast,

    // verilator lint_off UNUSEDSIGNAL
    input ingest_stat_t stat,
    // verilator lint_on UNUSEDSIGNAL
    input ingest_evt_t  evt,
    input logic         enable,

    // ENABLE and ring geometry as the framing stage sees them
    input logic                          framing_enable,
    input log2n_t                        log2_nr,
    input logic       [SLOT_INDEX_W-1:0] slot_mask,
    input area_base_t                    ring_base,
    input area_base_t                    status_base,

    input logic           item_valid,
    input logic           item_ready,
    input logic           item_header,
    input ring_geometry_t item_geometry
);

  // Packet starts around a change of the channel's ENABLE input, by their
  // distance in cycles from the change (entry SPAN is the cycle in which the
  // new value first shows). The top-level tests read these tables to show
  // that a header met the change in the cycle they aimed at.
  localparam int SPAN = 2;

  // Headers between the input and the slot or gather stage: two in the skid,
  // one in stage 1 and one at the framing output
  localparam int HEADERS_IN_FLIGHT = 4;
  localparam int FIFO_INDEX_W = $clog2(HEADERS_IN_FLIGHT);

  logic in_packet;
  logic header;
  logic enable_before;
  logic changed;
  logic [SPAN-1:0] header_seen;
  logic [SPAN-1:0] rise_seen;
  logic [SPAN-1:0] fall_seen;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned header_at_rise[2*SPAN+1];
  int unsigned header_at_fall[2*SPAN+1];
  // verilator lint_on UNUSEDSIGNAL

  logic framing_open;
  logic header_taken;
  logic header_handed;
  ring_geometry_t header_fifo[HEADERS_IN_FLIGHT];
  logic [FIFO_INDEX_W-1:0] fifo_head;
  logic [FIFO_INDEX_W-1:0] fifo_tail;
  logic [FIFO_INDEX_W:0] fifo_count;

  // The head is a public signal, so that the assertion samples that entry
  // alone and not the whole FIFO in every time step
  ring_geometry_t oldest_geometry  /* verilator public_flat_rd */;

  assign header = tvalid && tready && !in_packet;
  assign changed = enable != enable_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      enable_before <= 1'b0;
      header_seen <= '0;
      rise_seen <= '0;
      fall_seen <= '0;
    end else begin
      if (tvalid && tready) in_packet <= !tlast;
      enable_before <= enable;
      header_seen <= {header_seen[SPAN-2:0], header};
      rise_seen <= {rise_seen[SPAN-2:0], changed && enable};
      fall_seen <= {fall_seen[SPAN-2:0], changed && !enable};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_at_rise <= '{default: 0};
      header_at_fall <= '{default: 0};
    end else begin
      if (header && changed && enable) header_at_rise[SPAN] <= header_at_rise[SPAN] + 1;
      if (header && changed && !enable) header_at_fall[SPAN] <= header_at_fall[SPAN] + 1;
      for (int d = 1; d <= SPAN; d++) begin
        if (changed && enable && header_seen[d-1]) header_at_rise[SPAN-d] <= header_at_rise[SPAN-d] + 1;
        if (changed && !enable && header_seen[d-1]) header_at_fall[SPAN-d] <= header_at_fall[SPAN-d] + 1;
        if (header && rise_seen[d-1]) header_at_rise[SPAN+d] <= header_at_rise[SPAN+d] + 1;
        if (header && fall_seen[d-1]) header_at_fall[SPAN+d] <= header_at_fall[SPAN+d] + 1;
      end
    end
  end

  header_meets_enable_rise :
  cover property (@(posedge clk) disable iff (!rst_n) header && changed && enable);

  header_meets_enable_fall :
  cover property (@(posedge clk) disable iff (!rst_n) header && changed && !enable);

  // Counters step by at most one, or by a gap length
  function automatic logic stepped(logic [31:0] current, logic [31:0] previous);
    return (current == previous) || (current == previous + 32'd1);
  endfunction

  // Ring geometry of every header at its acceptance, in framing order. The
  // framing closes at reset and while ENABLE is 0 and opens again after the
  // next tlast, so only the headers it takes are queued.
  assign header_taken  = tvalid && tready && framing_enable && framing_open && !in_packet;
  assign header_handed = item_valid && item_ready && item_header;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framing_open <= 1'b0;
      fifo_head <= '0;
      fifo_tail <= '0;
      fifo_count <= '0;
    end else begin
      if (!framing_enable) framing_open <= 1'b0;
      else if (tvalid && tready && tlast) framing_open <= 1'b1;

      if (header_taken) begin
        header_fifo[fifo_tail] <= '{log2_nr, slot_mask, ring_base, status_base};
        fifo_tail <= fifo_tail + 1'b1;
      end
      if (header_handed) fifo_head <= fifo_head + 1'b1;
      fifo_count <= fifo_count + (FIFO_INDEX_W + 1)'(header_taken)
          - (FIFO_INDEX_W + 1)'(header_handed);
    end
  end

  assign oldest_geometry = header_fifo[fifo_head];

  a_header_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_taken && !header_handed |-> fifo_count < (FIFO_INDEX_W + 1)'(HEADERS_IN_FLIGHT));

  // The slot or gather stage takes each header with the geometry of its acceptance
  a_header_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_handed |-> fifo_count != '0 && item_geometry == oldest_geometry);

  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  a_pulses_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (stat.pulses == $past(
      stat.pulses
  )) || (stat.pulses == $past(
      stat.pulses
  ) + 64'd1));

  a_samples_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (stat.samples == $past(
      stat.samples
  )) || (stat.samples == $past(
      stat.samples
  ) + 64'd1));

  a_power_rises :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 stat.power >= $past(stat.power));

  a_counters_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 stepped(
      stat.gap_events, $past(stat.gap_events)
  ) && stepped(
      stat.duplicates, $past(stat.duplicates)
  ) && stepped(
      stat.resyncs, $past(stat.resyncs)
  ) && stepped(
      stat.short_pulses, $past(stat.short_pulses)
  ) && stepped(
      stat.long_pulses, $past(stat.long_pulses)
  ) && stepped(
      stat.overflows, $past(stat.overflows)
  ) && stepped(
      stat.write_errors, $past(stat.write_errors)
  ));

  a_gap_pulses_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (stat.gap_pulses != $past(
      stat.gap_pulses
  )) == (stat.gap_events != $past(
      stat.gap_events
  )));

  // Each event pulse goes with its counter. The first cycle after reset is
  // skipped, since $past there returns the count from before a one-cycle reset.
  a_gap_event :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 evt.gap == (stat.gap_events != $past(
      stat.gap_events
  )));

  a_resync_event :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 evt.resync == (stat.resyncs != $past(
      stat.resyncs
  )));

  a_overflow_event :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 evt.overflow == (stat.overflows != $past(
      stat.overflows
  )));

  a_write_error_event :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
      evt.write_error == (stat.write_errors != $past(
      stat.write_errors
  )));

endmodule

bind lip_ingest_chan lip_ingest_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(axis.tvalid),
    .tready(axis.tready),
    .tdata(axis.tdata),
    .tlast(axis.tlast),
    .stat(stat),
    .evt(evt),
    .enable(cfg.enable),
    .framing_enable(cfg_q.enable),
    .log2_nr(cfg_q.log2_nr),
    .slot_mask(slot_mask),
    .ring_base(cfg_q.ring_base[lip_pkg::AXI_ADDR_W-1:lip_ingest_pkg::BASE_ALIGN_W]),
    .status_base(cfg_q.status_base[lip_pkg::AXI_ADDR_W-1:lip_ingest_pkg::BASE_ALIGN_W]),
    .item_valid(item_valid),
    .item_ready(item_ready),
    .item_header(item.kind == lip_ingest_pkg::ITEM_HEADER),
    .item_geometry(item_geometry)
);
`endif
