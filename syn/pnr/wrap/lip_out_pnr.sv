// lip_out with flat ports for the layout flow
module lip_out_pnr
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

    // Memory writes
    output logic wr_aw_valid,
    output addr_t wr_aw_addr,
    output axi_len_t wr_aw_len,
    output logic wr_w_valid,
    output beat_t wr_w_data,
    output strb_t wr_w_strb,
    output logic wr_w_last,
    input logic wr_aw_ready,
    input logic wr_w_ready,
    input logic wr_b_valid,
    input resp_t wr_b_resp,

    output logic busy,
    output logic [1:0] evt_nonfinite,
    output logic evt_out_sat
);

  lip_pass_if pass ();
  lip_stream_if #(.LANES(2)) in ();
  lip_wr_if wr ();

  assign pass.ctl = pass_ctl;

  assign in.valid = in_valid;
  assign in.data = in_data;
  assign in.last = in_last;
  assign in.eop = in_eop;
  assign in.tag = in_tag;
  assign in_ready = in.ready;

  assign wr_aw_valid = wr.aw_valid;
  assign wr_aw_addr = wr.aw_addr;
  assign wr_aw_len = wr.aw_len;
  assign wr_w_valid = wr.w_valid;
  assign wr_w_data = wr.w_data;
  assign wr_w_strb = wr.w_strb;
  assign wr_w_last = wr.w_last;
  assign wr.aw_ready = wr_aw_ready;
  assign wr.w_ready = wr_w_ready;
  assign wr.b_valid = wr_b_valid;
  assign wr.b_resp = wr_b_resp;

  lip_evt_if evt ();
  assign evt_nonfinite = evt.nonfinite;
  assign evt_out_sat = evt.out_sat;

  lip_out #(
      .LOG2_N(LOG2_N)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass),
      .busy(busy),
      .in(in),
      .wr(wr),
      .evt(evt)
  );

endmodule
