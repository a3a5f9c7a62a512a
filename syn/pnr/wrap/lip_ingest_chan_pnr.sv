// One lip_ingest channel with flat ports, for the layout flow
module lip_ingest_chan_pnr
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input ingest_cfg_t cfg,
    input logic [31:0] release_pt,
    input logic [QUEUE_DEPTH-1:0] pend_valid,
    input logic [QUEUE_DEPTH-1:0] pend_channel,
    input logic [QUEUE_DEPTH-1:0][31:0] pend_last,

    // Digitizer
    input logic axis_tvalid,
    input logic [31:0] axis_tdata,
    input logic axis_tlast,
    output logic axis_tready,

    // Ring writes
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

    // Status
    output ingest_stat_t stat,
    output ingest_evt_t evt
);

  lip_axis_if axis ();
  lip_wr_if wr ();

  assign axis.tvalid = axis_tvalid;
  assign axis.tdata  = axis_tdata;
  assign axis.tlast  = axis_tlast;
  assign axis_tready = axis.tready;

  assign wr_aw_valid = wr.aw_valid;
  assign wr_aw_addr  = wr.aw_addr;
  assign wr_aw_len   = wr.aw_len;
  assign wr_w_valid  = wr.w_valid;
  assign wr_w_data   = wr.w_data;
  assign wr_w_strb   = wr.w_strb;
  assign wr_w_last   = wr.w_last;
  assign wr.aw_ready = wr_aw_ready;
  assign wr.w_ready  = wr_w_ready;
  assign wr.b_valid  = wr_b_valid;
  assign wr.b_resp   = wr_b_resp;

  lip_ingest_chan #(
      .BUILD  (BUILD),
      .LOG2_N (LOG2_N),
      .CHANNEL(1'b0)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .release_pt(release_pt),
      .pend_valid(pend_valid),
      .pend_channel(pend_channel),
      .pend_last(pend_last),
      .axis(axis),
      .wr(wr),
      .stat(stat),
      .evt(evt)
  );

endmodule
