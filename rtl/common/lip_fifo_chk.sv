`ifndef SYNTHESIS
// Occupancy and output rules of lip_fifo
module lip_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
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

  // Every entry leaves once, in order and unchanged
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] entries[DEPTH];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (push) begin
        entries[tail] <= in_data;
        tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + PTR_W'(1);
      end
      if (pop) head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + PTR_W'(1);
    end
  end

  // The head entry is a public signal, so that Verilator samples that one
  // entry for the assertion. It would otherwise fold the assign into the
  // property and copy the whole array in every time step.
  logic [WIDTH-1:0] head_entry  /* verilator public_flat_rd */;

  assign head_entry = entries[head];

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_data == head_entry)
  else $error("%m: entry lost, repeated or out of order");

  // The flop kind shows the head in the cycle after the push. The RAM kind
  // can leave the head empty while a read is on its way, for two cycles at most.
  localparam int HEAD_WAIT = USE_RAM ? 2 : 0;

  logic [2:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n || out_valid || count == '0) waiting <= '0;
    else if (waiting != 3'd7) waiting <= waiting + 3'd1;
  end

  a_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= 3'(HEAD_WAIT))
  else $error("%m: head empty for %0d cycles with %0d entries", waiting, count);

endmodule
`endif
