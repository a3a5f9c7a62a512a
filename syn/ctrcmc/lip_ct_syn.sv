// lip_ct with flat ports, for timing the unit alone
module lip_ct_syn
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = 10
) (
    input  logic             clk,
    input  logic             rst_n,
    input  pass_ctl_t        pass_ctl,
    output logic             busy,
    output logic             ar_valid,
    input  logic             ar_ready,
    output addr_t            ar_addr,
    output axi_len_t         ar_len,
    input  logic             r_valid,
    input  beat_t            r_data,
    input  logic             r_last,
    input  resp_t            r_resp,
    output logic             aw_valid,
    input  logic             aw_ready,
    output addr_t            aw_addr,
    output axi_len_t         aw_len,
    output logic             w_valid,
    input  logic             w_ready,
    output beat_t            w_data,
    output strb_t            w_strb,
    output logic             w_last,
    input  logic             b_valid,
    input  resp_t            b_resp,
    output logic             out_valid,
    input  logic             out_ready,
    output cplx_t     [ 1:0] out_data,
    output logic             out_last,
    output logic             out_eop,
    output tag_t             out_tag,
    input  logic             in_valid,
    output logic             in_ready,
    input  cplx_t     [ 1:0] in_data,
    input  logic             in_last,
    input  logic             in_eop,
    input  tag_t             in_tag,
    output logic             raw_valid,
    output logic      [31:0] raw_data,
    output logic      [31:0] raw_data_odd,
    output logic             raw_last,
    output logic             raw_eop,
    output logic             slot_bad
);

  lip_pass_if pass_if ();
  lip_rd_if rd_if ();
  lip_wr_if wr_if ();
  lip_stream_if #(.LANES(2)) out_if ();
  lip_stream_if #(.LANES(2)) in_if ();
  lip_raw_if raw_if ();
  lip_evt_if evt_if ();

  assign pass_if.ctl = pass_ctl;

  assign ar_valid = rd_if.ar_valid;
  assign ar_addr = rd_if.ar_addr;
  assign ar_len = rd_if.ar_len;
  assign rd_if.ar_ready = ar_ready;
  assign rd_if.r_valid = r_valid;
  assign rd_if.r_data = r_data;
  assign rd_if.r_last = r_last;
  assign rd_if.r_resp = r_resp;

  assign aw_valid = wr_if.aw_valid;
  assign aw_addr = wr_if.aw_addr;
  assign aw_len = wr_if.aw_len;
  assign wr_if.aw_ready = aw_ready;
  assign w_valid = wr_if.w_valid;
  assign w_data = wr_if.w_data;
  assign w_strb = wr_if.w_strb;
  assign w_last = wr_if.w_last;
  assign wr_if.w_ready = w_ready;
  assign wr_if.b_valid = b_valid;
  assign wr_if.b_resp = b_resp;

  assign out_valid = out_if.valid;
  assign out_data = out_if.data;
  assign out_last = out_if.last;
  assign out_eop = out_if.eop;
  assign out_tag = out_if.tag;
  assign out_if.ready = out_ready;

  assign in_if.valid = in_valid;
  assign in_if.data = in_data;
  assign in_if.last = in_last;
  assign in_if.eop = in_eop;
  assign in_if.tag = in_tag;
  assign in_ready = in_if.ready;

  assign raw_valid = raw_if.valid;
  assign raw_data = raw_if.data;
  assign raw_data_odd = raw_if.data_odd;
  assign raw_last = raw_if.last;
  assign raw_eop = raw_if.eop;
  assign slot_bad = evt_if.slot_bad;

  lip_ct #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_ct (
      .clk   (clk),
      .rst_n (rst_n),
      .pass  (pass_if),
      .busy  (busy),
      .rd    (rd_if),
      .wr    (wr_if),
      .rd_out(out_if),
      .wr_in (in_if),
      .raw   (raw_if),
      .evt   (evt_if)
  );

endmodule
