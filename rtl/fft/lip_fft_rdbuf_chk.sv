`ifndef SYNTHESIS
// RAM read data is never taken before it lands, and the buffer never overflows
module lip_fft_rdbuf_chk #(
    parameter int DEPTH   = 2,
    parameter int COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               take,
    input logic               land,
    input logic [COUNT_W-1:0] count
);

  a_take_landed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) take |-> (count != '0) || land)
  else $error("%m: read data taken before it landed");

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      land && !take |-> count < COUNT_W'(DEPTH))
  else $error("%m: read buffer overflow");

endmodule
`endif
