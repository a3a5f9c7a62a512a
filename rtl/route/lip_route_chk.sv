// Assertions on the fork and join of passes B and D
`ifndef SYNTHESIS
module lip_route_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pass_t pass_q,
    input logic join_valid,
    input logic sink_valid,
    input logic sink_ready,
    input logic fft0_pop,
    input logic fft1_pop,
    input logic fft0_last,
    input logic fft1_last,
    input tag_t fft0_tag,
    input tag_t fft1_tag,
    input logic ct_rd_valid,
    input logic ct_rd_ready,
    input logic [1:0] fork_done
);

  logic azimuth_pass;
  assign azimuth_pass = (pass_q == PASS_B) || (pass_q == PASS_D);

  // Both FFTs finish their lines together
  join_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    azimuth_pass && join_valid |-> (fft0_last == fft1_last) && (fft0_tag == fft1_tag));

  // The joined beat leaves both FFTs in the cycle the sink takes it
  join_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    azimuth_pass |-> ((sink_valid && sink_ready) == fft0_pop) && (fft0_pop == fft1_pop));

  // A beat is never taken twice by the same FFT
  fork_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    azimuth_pass && ct_rd_valid && ct_rd_ready |=> fork_done == 2'b00);

  // A forked beat stays offered until both FFTs took it
  fork_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    azimuth_pass && (fork_done != 2'b00) |-> ct_rd_valid);

endmodule

bind lip_route lip_route_chk u_route_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pass_q(pass_q),
    .join_valid(join_valid),
    .sink_valid(pass_q == PASS_B ? ct_wr.valid : out_in.valid),
    .sink_ready(pass_q == PASS_B ? ct_wr.ready : out_in.ready),
    .fft0_pop(fft0_out.valid && fft0_out.ready),
    .fft1_pop(fft1_out.valid && fft1_out.ready),
    .fft0_last(fft0_out.last),
    .fft1_last(fft1_out.last),
    .fft0_tag(fft0_out.tag),
    .fft1_tag(fft1_out.tag),
    .ct_rd_valid(ct_rd.valid),
    .ct_rd_ready(ct_rd.ready),
    .fork_done(fork_done)
);
`endif
