// lip_spmul with flat ports for the layout flow
module lip_spmul_pnr
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input pass_ctl_t pass_ctl,

    // Input
    input logic in_valid,
    output logic in_ready,
    input cplx_t [1:0] in_data,
    input logic in_last,
    input logic in_eop,
    input tag_t in_tag,

    // Output
    output logic out_valid,
    input logic out_ready,
    output cplx_t [1:0] out_data,
    output logic out_last,
    output logic out_eop,
    output tag_t out_tag,

    // Phasors
    input logic phasor_valid,
    output logic phasor_ready,
    input cplx_t [1:0] phasor_phasor,
    input index_t [1:0] phasor_win_idx,
    input logic phasor_last,
    input tag_t phasor_tag,

    output logic busy
);

  lip_pass_if pass ();
  lip_stream_if #(.LANES(2)) in ();
  lip_stream_if #(.LANES(2)) out ();
  lip_phasor_if phasor ();

  assign pass.ctl = pass_ctl;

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

  assign phasor.valid = phasor_valid;
  assign phasor.phasor = phasor_phasor;
  assign phasor.win_idx = phasor_win_idx;
  assign phasor.last = phasor_last;
  assign phasor.tag = phasor_tag;
  assign phasor_ready = phasor.ready;

  lip_spmul #(
      .LOG2_N(LOG2_N)
  ) u_spmul (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass),
      .busy(busy),
      .in(in),
      .out(out),
      .phasor(phasor)
  );

endmodule
