`ifndef SYNTHESIS
// Join and FIFO rules of one S2 multiply lane
module lip_spmul_lane_chk
  import lip_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  fire,
    input logic  in_last,
    input tag_t  in_tag,
    input logic  phasor_last,
    input tag_t  phasor_tag,
    input logic  fifo_push,
    input logic  fifo_in_ready,
    input logic  out_valid,
    input logic  out_ready,
    input cplx_t out_data
);

  a_join_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> in_tag == phasor_tag && in_last == phasor_last)
  else
    $error(
        "%m: data tag %0h last %0b against phasor tag %0h last %0b",
        in_tag,
        in_last,
        phasor_tag,
        phasor_last
    );

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("%m: pipeline beat found the output FIFO full");

  lip_handshake_chk #(
      .WIDTH(CPLX_W)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule

bind lip_spmul_lane lip_spmul_lane_chk u_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fire         (fire),
    .in_last      (in_last),
    .in_tag       (in_tag),
    .phasor_last  (phasor_last),
    .phasor_tag   (phasor_tag),
    .fifo_push    (valid_pipe[PIPE_LAT-1]),
    .fifo_in_ready(fifo_in_ready),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data)
);
`endif
