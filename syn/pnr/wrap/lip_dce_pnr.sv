// lip_dce with flat ports for the layout flow
module lip_dce_pnr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input pass_ctl_t pass_ctl,

    // Raw tap
    input logic raw_valid,
    input logic [31:0] raw_data,
    input logic [31:0] raw_data_odd,
    input logic raw_last,
    input logic raw_eop,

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

    output logic busy
);

  lip_pass_if pass ();
  lip_raw_if raw ();
  lip_wr_if wr ();

  assign pass.ctl = pass_ctl;

  assign raw.valid = raw_valid;
  assign raw.data = raw_data;
  assign raw.data_odd = raw_data_odd;
  assign raw.last = raw_last;
  assign raw.eop = raw_eop;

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

  lip_dce #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_dce (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass),
      .busy(busy),
      .raw(raw),
      .wr(wr)
  );

endmodule
