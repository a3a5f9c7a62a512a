`ifndef SYNTHESIS
// Stream and counter rules of one ingest channel
module lip_ingest_chk
  import lip_pkg::*;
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
    input ingest_evt_t  evt
);

  // Counters step by at most one, or by a gap length
  function automatic logic stepped(logic [31:0] current, logic [31:0] previous);
    return (current == previous) || (current == previous + 32'd1);
  endfunction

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

  // Each event pulse goes with its counter
  a_gap_event :
  assert property (@(posedge clk) disable iff (!rst_n) evt.gap == (stat.gap_events != $past(
      stat.gap_events
  )));

  a_resync_event :
  assert property (@(posedge clk) disable iff (!rst_n) evt.resync == (stat.resyncs != $past(
      stat.resyncs
  )));

  a_overflow_event :
  assert property (@(posedge clk) disable iff (!rst_n) evt.overflow == (stat.overflows != $past(
      stat.overflows
  )));

  a_write_error_event :
  assert property (@(posedge clk) disable iff (!rst_n)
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
    .evt(evt)
);
`endif
