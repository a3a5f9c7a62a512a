// Cover points of the ingest channels

// Framing, one instance per channel
module lip_ingest_hdr_cov (
    input logic clk,
    input logic rst_n,
    input logic in_pulse,
    input logic tvalid,
    input logic tready,
    input logic discard,
    input logic header,
    input logic gap,
    input logic duplicate,
    input logic resync
);

  ingest_stall_in_pulse: cover property (@(posedge clk) disable iff (!rst_n) in_pulse && !tvalid);
  ingest_backpressure_in_pulse: cover property (@(posedge clk) disable iff (!rst_n)
      in_pulse && tvalid && !tready);
  ingest_discard_to_last: cover property (@(posedge clk) disable iff (!rst_n) discard);
  ingest_header_gap: cover property (@(posedge clk) disable iff (!rst_n) header && gap);
  ingest_header_duplicate: cover property (@(posedge clk) disable iff (!rst_n) header && duplicate);
  ingest_header_resync: cover property (@(posedge clk) disable iff (!rst_n) header && resync);
  ingest_reset_in_pulse: cover property (@(posedge clk) !rst_n && in_pulse);

endmodule

bind lip_ingest_hdr lip_ingest_hdr_cov u_hdr_cov (
    .clk(clk),
    .rst_n(rst_n),
    .in_pulse(frame_state == FRAME_BODY),
    .tvalid(tvalid),
    .tready(tready),
    .discard(frame_state == FRAME_DISCARD && beat_valid && beat.enabled && !beat.last),
    .header(stage2_ready && stage1_valid && stage1_kind == ITEM_HEADER),
    .gap(header_class == CLASS_GAP),
    .duplicate(header_class == CLASS_DUPLICATE),
    .resync(header_class == CLASS_RESYNC)
);

// Slot events, from the RD slot writer or the CS gather
module lip_ingest_event_cov (
    input logic clk,
    input logic rst_n,
    input logic gap,
    input logic overflow,
    input logic [31:0] short_pulses,
    input logic [31:0] long_pulses
);

  logic [31:0] short_last;
  logic [31:0] long_last;

  always_ff @(posedge clk) begin
    short_last <= short_pulses;
    long_last  <= long_pulses;
  end

  ingest_gap_filled: cover property (@(posedge clk) disable iff (!rst_n) gap);
  ingest_overflow_drop: cover property (@(posedge clk) disable iff (!rst_n) overflow);
  ingest_short_pulse: cover property (@(posedge clk) disable iff (!rst_n)
      short_pulses != short_last);
  ingest_long_pulse: cover property (@(posedge clk) disable iff (!rst_n) long_pulses != long_last);

endmodule

bind lip_ingest_slot lip_ingest_event_cov u_event_cov (
    .clk(clk),
    .rst_n(rst_n),
    .gap(evt_gap),
    .overflow(evt_overflow),
    .short_pulses(short_pulses),
    .long_pulses(long_pulses)
);

bind lip_ingest_gather lip_ingest_event_cov u_event_cov (
    .clk(clk),
    .rst_n(rst_n),
    .gap(evt_gap),
    .overflow(evt_overflow),
    .short_pulses(short_pulses),
    .long_pulses(long_pulses)
);
