// lip_fft with flat ports for the layout flow
module lip_fft_pnr
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Input
    input logic in_valid,
    output logic in_ready,
    input cplx_t [0:0] in_data,
    input logic in_last,
    input logic in_eop,
    input tag_t in_tag,

    // Output
    output logic out_valid,
    input logic out_ready,
    output cplx_t [0:0] out_data,
    output logic out_last,
    output logic out_eop,
    output tag_t out_tag,

    input fft_cfg_t cfg,
    input logic flush,
    output logic busy
);

  lip_stream_if #(.LANES(1)) in ();
  lip_stream_if #(.LANES(1)) out ();

  assign in.valid = in_valid;
  assign in.data = in_data;
  assign in.last = in_last;
  assign in.eop = in_eop;
  assign in.tag = in_tag;
  assign in_ready = in.ready;

  assign out_valid = out.valid;
  assign out_data = out.data;
  assign out_last = out.last;
  assign out_eop = out.eop;
  assign out_tag = out.tag;
  assign out.ready = out_ready;

  lip_fft #(
      .LOG2_N(LOG2_N)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .flush(flush),
      .busy(busy),
      .in(in),
      .out(out)
  );

endmodule
