`ifndef SYNTHESIS
// The read and the write of one tick are in different banks
module lip_fft_reorder_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       en,
    input logic       write,
    input logic [1:0] read_bank,
    input logic [1:0] write_bank
);

  a_bank_apart :
  assert property (@(posedge clk) disable iff (!rst_n) en && write |-> read_bank != write_bank)
  else $error("%m: read and write in bank %0d", read_bank);

endmodule
`endif
