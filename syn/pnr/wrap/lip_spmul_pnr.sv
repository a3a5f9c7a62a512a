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
  lip_stream_if #(.LANES(1)) cs_in2 ();
  lip_stream_if #(.LANES(1)) cs_out2 ();
  lip_stream_if #(.LANES(1)) cs_in3 ();
  lip_stream_if #(.LANES(1)) cs_out3 ();
  lip_phasor_if cs_phasor1 ();
  lip_phasor_if cs_phasor2 ();
  lip_phasor_if cs_phasor3 ();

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
      .phasor(phasor),
      .in2(cs_in2),
      .out2(cs_out2),
      .in3(cs_in3),
      .out3(cs_out3),
      .phasor1(cs_phasor1),
      .phasor2(cs_phasor2),
      .phasor3(cs_phasor3)
  );

  // The RD build leaves the chirp scaling ports idle
  assign cs_in2.valid = 1'b0;
  assign cs_in2.data = '0;
  assign cs_in2.last = 1'b0;
  assign cs_in2.eop = 1'b0;
  assign cs_in2.tag = '0;
  assign cs_in3.valid = 1'b0;
  assign cs_in3.data = '0;
  assign cs_in3.last = 1'b0;
  assign cs_in3.eop = 1'b0;
  assign cs_in3.tag = '0;
  assign cs_out2.ready = 1'b0;
  assign cs_out3.ready = 1'b0;
  assign cs_phasor1.valid = 1'b0;
  assign cs_phasor1.phasor = '0;
  assign cs_phasor1.win_idx = '0;
  assign cs_phasor1.last = 1'b0;
  assign cs_phasor1.tag = '0;
  assign cs_phasor2.valid = 1'b0;
  assign cs_phasor2.phasor = '0;
  assign cs_phasor2.win_idx = '0;
  assign cs_phasor2.last = 1'b0;
  assign cs_phasor2.tag = '0;
  assign cs_phasor3.valid = 1'b0;
  assign cs_phasor3.phasor = '0;
  assign cs_phasor3.win_idx = '0;
  assign cs_phasor3.last = 1'b0;
  assign cs_phasor3.tag = '0;

endmodule
