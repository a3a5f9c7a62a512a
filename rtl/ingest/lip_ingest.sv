// Both digitizer channels into their raw rings, one lip_ingest_chan each.
// Every channel reports its last finished count to the sequencer. Only the
// RD ring layout is built so far.
module lip_ingest
  import lip_pkg::*;
#(
    // BUILD will select the CS gather layout, which is not built yet
    // verilator lint_off UNUSEDPARAM
    parameter int BUILD  = BUILD_RD,
    // verilator lint_on UNUSEDPARAM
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
      .LOG2_N(LOG2_N)
  ) u_chan0 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(ctl.cfg[0]),
      .release_pt(ctl.release_pt[0]),
      .axis(axis0),
      .wr(wr0),
      .stat(ctl.stat[0]),
      .evt(ctl.evt[0])
  );

  lip_ingest_chan #(
      .LOG2_N(LOG2_N)
  ) u_chan1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(ctl.cfg[1]),
      .release_pt(ctl.release_pt[1]),
      .axis(axis1),
      .wr(wr1),
      .stat(ctl.stat[1]),
      .evt(ctl.evt[1])
  );

  assign ctl.done_valid = {ctl.stat[1].last_valid, ctl.stat[0].last_valid};
  assign ctl.done_count = {ctl.stat[1].last_count, ctl.stat[0].last_count};

endmodule
