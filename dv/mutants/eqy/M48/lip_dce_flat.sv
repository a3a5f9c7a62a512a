// CS build of lip_dce with its interfaces brought out as plain ports
module lip_dce_flat
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input pass_ctl_t pass_ctl,
    output logic busy,

    input logic raw_valid,
    input logic [31:0] raw_data,
    input logic [31:0] raw_data_odd,
    input logic raw_last,
    input logic raw_eop,

    output logic aw_valid,
    input logic aw_ready,
    output addr_t aw_addr,
    output axi_len_t aw_len,
    output logic w_valid,
    input logic w_ready,
    output beat_t w_data,
    output strb_t w_strb,
    output logic w_last,
    input logic b_valid,
    input resp_t b_resp
);

  lip_pass_if pass ();
  lip_raw_if raw ();
  lip_wr_if wr ();

  assign pass.ctl = pass_ctl;
  assign pass.busy = '0;

  assign raw.valid = raw_valid;
  assign raw.data = raw_data;
  assign raw.data_odd = raw_data_odd;
  assign raw.last = raw_last;
  assign raw.eop = raw_eop;

  assign aw_valid = wr.aw_valid;
  assign wr.aw_ready = aw_ready;
  assign aw_addr = wr.aw_addr;
  assign aw_len = wr.aw_len;
  assign w_valid = wr.w_valid;
  assign wr.w_ready = w_ready;
  assign w_data = wr.w_data;
  assign w_strb = wr.w_strb;
  assign w_last = wr.w_last;
  assign wr.b_valid = b_valid;
  assign wr.b_resp = b_resp;

  lip_dce #(
      .BUILD (BUILD_CS),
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
