// lip_out with a flat two-lane input, for timing the unit alone
module lip_out_syn
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    lip_pass_if.unit pass,
    output logic busy,

    input  logic        in_valid,
    output logic        in_ready,
    input  cplx_t [1:0] in_data,
    input  logic        in_last,
    input  logic        in_eop,
    input  tag_t        in_tag,

    lip_wr_if.src  wr,
    lip_evt_if.out evt
);

  lip_stream_if #(.LANES(2)) in_if ();

  assign in_if.valid = in_valid;
  assign in_if.data = in_data;
  assign in_if.last = in_last;
  assign in_if.eop = in_eop;
  assign in_if.tag = in_tag;
  assign in_ready = in_if.ready;

  lip_out #(
      .LOG2_N(LOG2_N)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .pass (pass),
      .busy (busy),
      .in   (in_if),
      .wr   (wr),
      .evt  (evt)
  );

endmodule
