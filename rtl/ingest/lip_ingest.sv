// Both digitizer channels into their raw rings, one lip_ingest_chan each.
// Every channel reports its last finished count to the sequencer. BUILD
// selects the RD ring layout or the CS four-pulse gather.
module lip_ingest
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    lip_axis_if.slv axis0,
    lip_axis_if.slv axis1,
    lip_wr_if.src wr0,
    lip_wr_if.src wr1,
    lip_ingest_if.ingest ctl
);

  lip_ingest_chan #(
      .BUILD  (BUILD),
      .LOG2_N (LOG2_N),
      .CHANNEL(1'b0)
  ) u_chan0 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(ctl.cfg[0]),
      .release_pt(ctl.release_pt[0]),
      .pend_valid(ctl.pend_valid),
      .pend_channel(ctl.pend_channel),
      .pend_last(ctl.pend_last),
      .axis(axis0),
      .wr(wr0),
      .stat(ctl.stat[0]),
      .evt(ctl.evt[0])
  );

  lip_ingest_chan #(
      .BUILD  (BUILD),
      .LOG2_N (LOG2_N),
      .CHANNEL(1'b1)
  ) u_chan1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(ctl.cfg[1]),
      .release_pt(ctl.release_pt[1]),
      .pend_valid(ctl.pend_valid),
      .pend_channel(ctl.pend_channel),
      .pend_last(ctl.pend_last),
      .axis(axis1),
      .wr(wr1),
      .stat(ctl.stat[1]),
      .evt(ctl.evt[1])
  );

  assign ctl.done_valid = {ctl.stat[1].last_valid, ctl.stat[0].last_valid};
  assign ctl.done_count = {ctl.stat[1].last_count, ctl.stat[0].last_count};

endmodule
