// Pulse and event counters of one ingest channel
module lip_ingest_count
  import lip_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 header,
    input header_class_t        header_class,
    input logic          [31:0] header_gap,
    input logic          [31:0] header_expect,
    input logic                 pulse,
    input logic                 overflow,
    input logic                 short_pulse,
    input logic                 long_pulse,

    output logic [63:0] pulses,
    output logic [31:0] gap_events,
    output logic [31:0] gap_pulses,
    output logic [31:0] first_missing,
    output logic [31:0] duplicates,
    output logic [31:0] resyncs,
    output logic [31:0] short_pulses,
    output logic [31:0] long_pulses,
    output logic [31:0] overflows,
    output logic        evt_gap,
    output logic        evt_resync,
    output logic        evt_overflow
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulses <= '0;
      gap_events <= '0;
      gap_pulses <= '0;
      first_missing <= '0;
      duplicates <= '0;
      resyncs <= '0;
      short_pulses <= '0;
      long_pulses <= '0;
      overflows <= '0;
      evt_gap <= 1'b0;
      evt_resync <= 1'b0;
      evt_overflow <= 1'b0;
    end else begin
      evt_gap <= 1'b0;
      evt_resync <= 1'b0;
      evt_overflow <= 1'b0;
      if (header) begin
        case (header_class)
          CLASS_DUPLICATE: duplicates <= duplicates + 32'd1;
          CLASS_GAP: begin
            gap_events <= gap_events + 32'd1;
            gap_pulses <= gap_pulses + header_gap;
            first_missing <= header_expect;
            evt_gap <= 1'b1;
          end
          CLASS_RESYNC: begin
            resyncs <= resyncs + 32'd1;
            evt_resync <= 1'b1;
          end
          default: ;
        endcase
      end
      if (pulse) pulses <= pulses + 64'd1;
      if (overflow) begin
        overflows <= overflows + 32'd1;
        evt_overflow <= 1'b1;
      end
      if (short_pulse) short_pulses <= short_pulses + 32'd1;
      if (long_pulse) long_pulses <= long_pulses + 32'd1;
    end
  end

endmodule
