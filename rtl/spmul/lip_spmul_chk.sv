`ifndef SYNTHESIS
// Stream rules and the pass C join of lip_spmul
module lip_spmul_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stop,
    input pass_t pass_type,
    input logic mult_pass,
    input logic fire,
    input logic in_last,
    input tag_t in_tag,
    input logic phasor_last,
    input tag_t phasor_tag,
    input logic out_valid,
    input logic out_ready,
    input cplx_t [1:0] out_data
);

  // A stop empties the output FIFO, or the CS lanes, in the next cycle with
  // valid high, so every check pauses over that cycle
  logic stopped;
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) stopped <= 1'b0;
    else stopped <= stop;
  end

  assign checking = rst_n && !stopped;

  a_join_tag :
  assert property (@(posedge clk) disable iff (!checking)
      fire && mult_pass && pass_type == PASS_C |-> in_tag == phasor_tag && in_last == phasor_last)
  else
    $error(
        "%m: data tag %0h last %0b against phasor tag %0h last %0b",
        in_tag,
        in_last,
        phasor_tag,
        phasor_last
    );

  lip_handshake_chk #(
      .WIDTH(2 * CPLX_W)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(checking),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule

bind lip_spmul lip_spmul_chk u_spmul_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .stop       (pass.ctl.stop),
    .pass_type  (pass_type),
    .mult_pass  (mult_pass),
    .fire       (fire),
    .in_last    (in.last),
    .in_tag     (in.tag),
    .phasor_last(phasor.last),
    .phasor_tag (phasor.tag),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_data   (out.data)
);
`endif
