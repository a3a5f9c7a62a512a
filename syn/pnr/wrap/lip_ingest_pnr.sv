// lip_ingest with flat ports for the layout flow
module lip_ingest_pnr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Digitizer 0
    input logic axis0_tvalid,
    input logic [31:0] axis0_tdata,
    input logic axis0_tlast,
    output logic axis0_tready,

    // Digitizer 1
    input logic axis1_tvalid,
    input logic [31:0] axis1_tdata,
    input logic axis1_tlast,
    output logic axis1_tready,

    // Ring writes, channel 0
    output logic wr0_aw_valid,
    output addr_t wr0_aw_addr,
    output axi_len_t wr0_aw_len,
    output logic wr0_w_valid,
    output beat_t wr0_w_data,
    output strb_t wr0_w_strb,
    output logic wr0_w_last,
    input logic wr0_aw_ready,
    input logic wr0_w_ready,
    input logic wr0_b_valid,
    input resp_t wr0_b_resp,

    // Ring writes, channel 1
    output logic wr1_aw_valid,
    output addr_t wr1_aw_addr,
    output axi_len_t wr1_aw_len,
    output logic wr1_w_valid,
    output beat_t wr1_w_data,
    output strb_t wr1_w_strb,
    output logic wr1_w_last,
    input logic wr1_aw_ready,
    input logic wr1_w_ready,
    input logic wr1_b_valid,
    input resp_t wr1_b_resp,

    input ingest_cfg_t [1:0] cfg,
    input logic [1:0][31:0] release_pt,
    output ingest_stat_t [1:0] stat,
    output ingest_evt_t [1:0] evt,
    output logic [1:0] done_valid,
    output logic [1:0][31:0] done_count
);

  lip_axis_if axis0 ();
  lip_axis_if axis1 ();
  lip_wr_if wr0 ();
  lip_wr_if wr1 ();

  assign axis0.tvalid = axis0_tvalid;
  assign axis0.tdata  = axis0_tdata;
  assign axis0.tlast  = axis0_tlast;
  assign axis0_tready = axis0.tready;

  assign axis1.tvalid = axis1_tvalid;
  assign axis1.tdata  = axis1_tdata;
  assign axis1.tlast  = axis1_tlast;
  assign axis1_tready = axis1.tready;

  assign wr0_aw_valid = wr0.aw_valid;
  assign wr0_aw_addr  = wr0.aw_addr;
  assign wr0_aw_len   = wr0.aw_len;
  assign wr0_w_valid  = wr0.w_valid;
  assign wr0_w_data   = wr0.w_data;
  assign wr0_w_strb   = wr0.w_strb;
  assign wr0_w_last   = wr0.w_last;
  assign wr0.aw_ready = wr0_aw_ready;
  assign wr0.w_ready  = wr0_w_ready;
  assign wr0.b_valid  = wr0_b_valid;
  assign wr0.b_resp   = wr0_b_resp;

  assign wr1_aw_valid = wr1.aw_valid;
  assign wr1_aw_addr  = wr1.aw_addr;
  assign wr1_aw_len   = wr1.aw_len;
  assign wr1_w_valid  = wr1.w_valid;
  assign wr1_w_data   = wr1.w_data;
  assign wr1_w_strb   = wr1.w_strb;
  assign wr1_w_last   = wr1.w_last;
  assign wr1.aw_ready = wr1_aw_ready;
  assign wr1.w_ready  = wr1_w_ready;
  assign wr1.b_valid  = wr1_b_valid;
  assign wr1.b_resp   = wr1_b_resp;

  lip_ingest_if ctl ();
  assign ctl.cfg = cfg;
  assign ctl.release_pt = release_pt;
  assign stat = ctl.stat;
  assign evt = ctl.evt;
  assign done_valid = ctl.done_valid;
  assign done_count = ctl.done_count;

  lip_ingest #(
      .BUILD (BUILD),
      .LOG2_N(LOG2_N)
  ) u_ingest (
      .clk  (clk),
      .rst_n(rst_n),
      .axis0(axis0),
      .axis1(axis1),
      .wr0  (wr0),
      .wr1  (wr1),
      .ctl  (ctl)
  );

endmodule
