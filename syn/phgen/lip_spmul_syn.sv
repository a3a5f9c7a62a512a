// lip_spmul with flat ports, for timing the unit alone
module lip_spmul_syn
  import lip_pkg::*;
#(
    parameter int LOG2_N = 10
) (
    input  logic            clk,
    input  logic            rst_n,
    input  pass_ctl_t       pass_ctl,
    output logic            busy,
    input  logic            in_valid,
    output logic            in_ready,
    input  cplx_t     [1:0] in_data,
    input  logic            in_last,
    input  logic            in_eop,
    input  tag_t            in_tag,
    output logic            out_valid,
    input  logic            out_ready,
    output cplx_t     [1:0] out_data,
    output logic            out_last,
    output logic            out_eop,
    output tag_t            out_tag,
    input  logic            phasor_valid,
    output logic            phasor_ready,
    input  cplx_t     [1:0] phasor_data,
    input  index_t    [1:0] phasor_win_idx,
    input  logic            phasor_last,
    input  tag_t            phasor_tag
);

  lip_pass_if pass_if ();
  lip_stream_if #(.LANES(2)) in_if ();
  lip_stream_if #(.LANES(2)) out_if ();
  lip_phasor_if phasor_if ();
  lip_stream_if #(.LANES(1)) cs_in2 ();
  lip_stream_if #(.LANES(1)) cs_out2 ();
  lip_stream_if #(.LANES(1)) cs_in3 ();
  lip_stream_if #(.LANES(1)) cs_out3 ();
  lip_phasor_if cs_phasor1 ();
  lip_phasor_if cs_phasor2 ();
  lip_phasor_if cs_phasor3 ();

  assign pass_if.ctl = pass_ctl;

  assign in_if.valid = in_valid;
  assign in_if.data = in_data;
  assign in_if.last = in_last;
  assign in_if.eop = in_eop;
  assign in_if.tag = in_tag;
  assign in_ready = in_if.ready;

  assign out_valid = out_if.valid;
  assign out_data = out_if.data;
  assign out_last = out_if.last;
  assign out_eop = out_if.eop;
  assign out_tag = out_if.tag;
  assign out_if.ready = out_ready;

  assign phasor_if.valid = phasor_valid;
  assign phasor_if.phasor = phasor_data;
  assign phasor_if.win_idx = phasor_win_idx;
  assign phasor_if.last = phasor_last;
  assign phasor_if.tag = phasor_tag;
  assign phasor_ready = phasor_if.ready;

  lip_spmul #(
      .LOG2_N(LOG2_N)
  ) u_spmul (
      .clk    (clk),
      .rst_n  (rst_n),
      .pass   (pass_if),
      .busy   (busy),
      .in     (in_if),
      .out    (out_if),
      .phasor (phasor_if),
      .in2    (cs_in2),
      .out2   (cs_out2),
      .in3    (cs_in3),
      .out3   (cs_out3),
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
