// lip_rcmc with flat ports for the layout flow
module lip_rcmc_pnr
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input  logic             clk,
    input  logic             rst_n,
    input  pass_ctl_t        pass_ctl,
    output logic             busy,
    input  logic             in_valid,
    output logic             in_ready,
    input  cplx_t     [ 1:0] in_data,
    input  logic             in_last,
    input  logic             in_eop,
    input  tag_t             in_tag,
    output logic             out_valid,
    input  logic             out_ready,
    output cplx_t     [ 1:0] out_data,
    output logic             out_last,
    output logic             out_eop,
    output tag_t             out_tag,
    input  logic             shift_valid,
    output logic             shift_ready,
    input  logic      [95:0] shift_start,
    input  logic      [63:0] shift_slope,
    input  tag_t             shift_tag,
    output logic             shift_sat
);

  lip_pass_if pass_if ();
  lip_stream_if #(.LANES(2)) in_if ();
  lip_stream_if #(.LANES(2)) out_if ();
  lip_shift_if shift_if ();
  lip_evt_if evt_if ();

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

  assign shift_if.valid = shift_valid;
  assign shift_if.start = shift_start;
  assign shift_if.slope = shift_slope;
  assign shift_if.tag = shift_tag;
  assign shift_ready = shift_if.ready;
  assign shift_sat = evt_if.shift_sat;

  lip_rcmc #(
      .LOG2_N(LOG2_N)
  ) u_rcmc (
      .clk  (clk),
      .rst_n(rst_n),
      .pass (pass_if),
      .busy (busy),
      .in   (in_if),
      .out  (out_if),
      .shift(shift_if),
      .evt  (evt_if)
  );

endmodule
