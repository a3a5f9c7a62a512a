`ifndef SYNTHESIS
// Stream, pass and format rules of lip_out
module lip_out_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input pass_ctl_t ctl,
    // verilator lint_on UNUSEDSIGNAL
    input logic busy,
    input logic in_valid,
    input logic in_ready,
    input cplx_t [1:0] in_data,
    input logic in_last,
    input logic in_eop,
    input tag_t in_tag,
    input logic discarding
);

  logic [31:0] line;

  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_last
  ) && $stable(
      in_eop
  ) && $stable(
      in_tag
  ));

  // Submission lets only the three formats through, and SLC with one look
  a_format_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.start && (ctl.pass == PASS_D || ctl.pass == PASS_S3) |->
      ctl.prm.out_fmt != 2'd3 &&
      (ctl.prm.out_fmt != FMT_SLC || (ctl.prm.looks_rg_m1 == '0 && ctl.prm.looks_az_m1 == '0)));

  a_eop_ends_line :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_eop |-> in_last);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.start && (ctl.pass == PASS_D || ctl.pass == PASS_S3) |=> busy);

  // The tag carries the low bits of the line number
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      line <= '0;
    end else if (in_valid && in_ready && !discarding) begin
      if (in_tag != tag_t'(line)) $error("%m: tag %0d on line %0d", in_tag, line);
      if (in_last) line <= line + 32'd1;
    end
  end

endmodule

bind lip_out lip_out_chk u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl(pass.ctl),
    .busy(busy),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .in_data(in.data),
    .in_last(in.last),
    .in_eop(in.eop),
    .in_tag(in.tag),
    .discarding(discarding)
);
`endif
