`ifndef SYNTHESIS
// Rules of one chirp scaling phase lane
module lip_phgen_cs_lane_chk
  import lip_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         fifo_push,
    input logic         fifo_in_ready,
    input logic   [4:0] occupancy,
    input logic   [4:0] fifo_count,
    input logic         loaded,
    input count_t       sample,
    input count_t       line_len,
    input logic         load,
    input logic         fire,
    input logic         line_end,
    input logic         phasor_valid,
    input logic         phasor_ready,
    input cplx_t        phasor_data,
    input logic         phasor_last
);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("%m: sincos beat found the output FIFO full");

  a_fifo_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= occupancy)
  else $error("%m: FIFO holds %0d beats but only %0d entered", fifo_count, occupancy);

  a_sample_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |-> sample < line_len)
  else $error("%m: sample %0d outside a line of %0d", sample, line_len);

  // New seeds only replace a line that has ended
  a_load_at_line_end :
  assert property (@(posedge clk) disable iff (!rst_n) load && loaded |-> fire && line_end)
  else $error("%m: seeds loaded in the middle of a line");

  lip_handshake_chk #(
      .WIDTH(CPLX_W + 1)
  ) u_phasor_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(phasor_valid),
      .ready(phasor_ready),
      .data ({phasor_last, phasor_data})
  );

endmodule

bind lip_phgen_cs_lane lip_phgen_cs_lane_chk u_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n && enable),
    .fifo_push    (valid_pipe[SINCOS_LAT-1]),
    .fifo_in_ready(fifo_in_ready),
    .occupancy    (5'(occupancy)),
    .fifo_count   (5'(fifo_count)),
    .loaded       (loaded),
    .sample       (sample),
    .line_len     (line_len),
    .load         (load),
    .fire         (fire),
    .line_end     (line_end),
    .phasor_valid (phasor.valid),
    .phasor_ready (phasor.ready),
    .phasor_data  (phasor.phasor[0]),
    .phasor_last  (phasor.last)
);
`endif
