// lip_ct with flat ports for the layout flow
module lip_ct_pnr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input pass_ctl_t pass_ctl,

    // Memory reads
    output logic rd_ar_valid,
    output addr_t rd_ar_addr,
    output axi_len_t rd_ar_len,
    input logic rd_ar_ready,
    input logic rd_r_valid,
    input beat_t rd_r_data,
    input logic rd_r_last,
    input resp_t rd_r_resp,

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

    // To the datapath
    output logic rd_out_valid,
    input logic rd_out_ready,
    output cplx_t [1:0] rd_out_data,
    output logic rd_out_last,
    output logic rd_out_eop,
    output tag_t rd_out_tag,

    // From the datapath
    input logic wr_in_valid,
    output logic wr_in_ready,
    input cplx_t [1:0] wr_in_data,
    input logic wr_in_last,
    input logic wr_in_eop,
    input tag_t wr_in_tag,

    // Raw tap
    output logic raw_valid,
    output logic [31:0] raw_data,
    output logic raw_last,
    output logic raw_eop,

    output logic busy,
    output logic evt_slot_bad
);

  lip_pass_if pass ();
  lip_rd_if rd ();
  lip_wr_if wr ();
  lip_stream_if #(.LANES(2)) rd_out ();
  lip_stream_if #(.LANES(2)) wr_in ();
  lip_raw_if raw ();

  assign pass.ctl = pass_ctl;

  assign rd_ar_valid = rd.ar_valid;
  assign rd_ar_addr = rd.ar_addr;
  assign rd_ar_len = rd.ar_len;
  assign rd.ar_ready = rd_ar_ready;
  assign rd.r_valid = rd_r_valid;
  assign rd.r_data = rd_r_data;
  assign rd.r_last = rd_r_last;
  assign rd.r_resp = rd_r_resp;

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

  assign rd_out_valid = rd_out.valid;
  assign rd_out_data = rd_out.data;
  assign rd_out_last = rd_out.last;
  assign rd_out_eop = rd_out.eop;
  assign rd_out_tag = rd_out.tag;
  assign rd_out.ready = rd_out_ready;

  assign wr_in.valid = wr_in_valid;
  assign wr_in.data = wr_in_data;
  assign wr_in.last = wr_in_last;
  assign wr_in.eop = wr_in_eop;
  assign wr_in.tag = wr_in_tag;
  assign wr_in_ready = wr_in.ready;

  assign raw_valid = raw.valid;
  assign raw_data = raw.data;
  assign raw_last = raw.last;
  assign raw_eop = raw.eop;

  lip_evt_if evt ();
  assign evt_slot_bad = evt.slot_bad;

  lip_ct #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_ct (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass),
      .busy(busy),
      .rd(rd),
      .wr(wr),
      .rd_out(rd_out),
      .wr_in(wr_in),
      .raw(raw),
      .evt(evt)
  );

endmodule
