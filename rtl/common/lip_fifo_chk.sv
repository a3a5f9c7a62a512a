`ifndef SYNTHESIS
// Occupancy and output rules of lip_fifo
module lip_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("%m: count %0d above depth %0d", count, DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !in_ready)
  else $error("%m: ready while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("%m: valid while empty");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) count < COUNT_W'(DEPTH) |-> in_ready)
  else $error("%m: not ready with room");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("%m: count does not follow push and pop");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("%m: head changed while stalled");

endmodule
`endif
