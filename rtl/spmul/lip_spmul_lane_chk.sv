`ifndef SYNTHESIS
// Join and FIFO rules of one multiply lane
module lip_spmul_lane_chk
  import lip_pkg::*;
#(
    parameter int COUNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic fire,
    input logic use_phasor,
    input logic in_last,
    input tag_t in_tag,
    input logic phasor_last,
    input tag_t phasor_tag,
    input logic fifo_push,
    input logic fifo_in_ready,
    input logic [COUNT_W-1:0] occupancy,
    input logic [COUNT_W-1:0] fifo_count,
    input logic out_valid,
    input logic out_ready,
    input cplx_t out_data
);

  // The flush empties the FIFO with valid high, so the checks pause over it
  logic checking;

  assign checking = rst_n && !flush;

  a_join_tag :
  assert property (@(posedge clk) disable iff (!checking)
      fire && use_phasor |-> in_tag == phasor_tag && in_last == phasor_last)
  else
    $error(
        "%m: data tag %0h last %0b against phasor tag %0h last %0b",
        in_tag,
        in_last,
        phasor_tag,
        phasor_last
    );

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!checking) fifo_push |-> fifo_in_ready)
  else $error("%m: pipeline beat found the output FIFO full");

  a_fifo_within_occupancy :
  assert property (@(posedge clk) disable iff (!checking) fifo_count <= occupancy)
  else $error("%m: FIFO holds %0d beats but only %0d entered", fifo_count, occupancy);

  lip_handshake_chk #(
      .WIDTH(CPLX_W)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(checking),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule

bind lip_spmul_lane lip_spmul_lane_chk #(
    .COUNT_W(OCC_W)
) u_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .fire         (fire),
    .use_phasor   (use_phasor),
    .in_last      (in_last),
    .in_tag       (in_tag),
    .phasor_last  (phasor_last),
    .phasor_tag   (phasor_tag),
    .fifo_push    (valid_pipe[PIPE_LAT-1]),
    .fifo_in_ready(fifo_in_ready),
    .occupancy    (occupancy),
    .fifo_count   (fifo_count),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data)
);
`endif
