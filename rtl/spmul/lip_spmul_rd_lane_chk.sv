`ifndef SYNTHESIS
// FIFO rules of one RD multiply lane
module lip_spmul_rd_lane_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic fifo_push,
    input logic fifo_in_ready,
    input logic [4:0] occupancy,
    input logic [4:0] fifo_count
);

  // The flush empties the FIFO with valid high, so the checks pause over it
  logic checking;

  assign checking = rst_n && !flush;

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!checking) fifo_push |-> fifo_in_ready)
  else $error("%m: pipeline beat found the output FIFO full");

  a_fifo_within_occupancy :
  assert property (@(posedge clk) disable iff (!checking) fifo_count <= occupancy)
  else $error("%m: FIFO holds %0d beats but only %0d entered", fifo_count, occupancy);

endmodule

bind lip_spmul_rd_lane lip_spmul_rd_lane_chk u_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .fifo_push    (valid_pipe[PIPE_LAT-1]),
    .fifo_in_ready(fifo_in_ready),
    .occupancy    (5'(occupancy)),
    .fifo_count   (5'(fifo_count))
);
`endif
