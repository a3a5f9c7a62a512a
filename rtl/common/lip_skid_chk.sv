`ifndef SYNTHESIS
// Occupancy and output rules of lip_skid, from its ports alone
module lip_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + 2'(in_valid && in_ready) - 2'(out_valid && out_ready);
    end
  end

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2)
  else $error("%m: more than two entries");

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0))
  else $error("%m: out_valid does not match occupancy");

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held != 2'd2))
  else $error("%m: in_ready does not match occupancy");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("%m: output changed while stalled");

  // Every entry leaves once, in order and unchanged
  logic [WIDTH-1:0] entries[2];
  logic head;
  logic tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= 1'b0;
      tail <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        entries[tail] <= in_data;
        tail <= !tail;
      end
      if (out_valid && out_ready) head <= !head;
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |-> out_data == entries[head])
  else $error("%m: entry lost, repeated or out of order");

endmodule
`endif
