`ifndef SYNTHESIS
// Gather buffer port sharing and drain ordering of one CS ingest channel
module lip_ingest_buf_chk #(
    parameter int CP_W = 13
) (
    input logic clk,
    input logic rst_n,

    input logic            we,
    input logic [     1:0] lane,
    input logic [CP_W-1:0] cp,
    input logic            read_go,
    input logic            held_valid,
    input logic            hand_valid,
    input logic            drain_idle,
    input logic            drain_busy,
    input logic            follow,
    input logic [  CP_W:0] pair_count,
    input logic            follow_done,
    input logic            lane3_we,
    input logic            beat_push,
    input logic            beat_in_ready
);

  // One port per lane: reads and writes each at most every other cycle, and a
  // held write goes in alone
  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) read_go |=> !read_go);

  a_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) we |=> !we);

  a_held_alone :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !read_go && !we);

  // A write of the next group never overtakes the drain at its cell pair
  a_write_behind_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      we && drain_busy && !(follow && lane == 2'd3) |-> pair_count > (CP_W + 1)'(cp));

  // The drain reads a cell pair of a followed pulse only after its lane-3
  // word has gone into the RAM
  logic [CP_W:0] landed;

  always_ff @(posedge clk) begin
    if (!rst_n || hand_valid) landed <= '0;
    else if (lane3_we) landed <= landed + (CP_W + 1)'(1);
  end

  a_read_behind_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_go && follow && !follow_done |-> landed > pair_count);

  a_hand_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hand_valid |-> drain_idle);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_in_ready);

endmodule

bind lip_ingest_buf lip_ingest_buf_chk #(
    .CP_W(CP_W)
) u_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .we(we),
    .lane(lane),
    .cp(cp),
    .read_go(read_go),
    .held_valid(held_valid),
    .hand_valid(hand_valid),
    .drain_idle(state == DRAIN_IDLE),
    .drain_busy(drain_busy),
    .follow(group.follow),
    .pair_count(pair_count),
    .follow_done(follow_done),
    .lane3_we(g_lane[3].lane_we),
    .beat_push(land_valid[RAM_RD_LAT-1]),
    .beat_in_ready(beat_in_ready)
);
`endif
