// lip_fft with flat ports, for timing the unit alone
module lip_fft_syn
  import lip_pkg::*;
#(
    parameter int LOG2_N = 10
) (
    input  logic     clk,
    input  logic     rst_n,
    input  fft_cfg_t cfg,
    input  logic     flush,
    output logic     busy,
    input  logic     in_valid,
    output logic     in_ready,
    input  cplx_t    in_data,
    input  logic     in_last,
    input  logic     in_eop,
    input  tag_t     in_tag,
    output logic     out_valid,
    input  logic     out_ready,
    output cplx_t    out_data,
    output logic     out_last,
    output logic     out_eop,
    output tag_t     out_tag
);

  lip_stream_if #(.LANES(1)) in_if ();
  lip_stream_if #(.LANES(1)) out_if ();

  assign in_if.valid = in_valid;
  assign in_if.data[0] = in_data;
  assign in_if.last = in_last;
  assign in_if.eop = in_eop;
  assign in_if.tag = in_tag;
  assign in_ready = in_if.ready;

  assign out_valid = out_if.valid;
  assign out_data = out_if.data[0];
  assign out_last = out_if.last;
  assign out_eop = out_if.eop;
  assign out_tag = out_if.tag;
  assign out_if.ready = out_ready;

  lip_fft #(
      .LOG2_N(LOG2_N)
  ) u_fft (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .flush(flush),
      .busy (busy),
      .in   (in_if),
      .out  (out_if)
  );

endmodule
