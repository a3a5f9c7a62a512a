// lip_out_wr with its write interface brought out as plain ports
module lip_out_wr_flat
  import lip_pkg::*;
#(
    parameter int BLOCK_DEPTH = 16,
    parameter int BURST_DEPTH = 8,
    parameter int SAMPLES_PER_BLOCK = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [1:0] block_valid,
    input logic [1:0][SAMPLES_PER_BLOCK-1:0][CPLX_W-1:0] block_data,
    input logic [1:0][SAMPLES_PER_BLOCK-1:0] block_strobe,
    input logic [1:0] burst_valid,
    input addr_t [1:0] burst_addr,
    input axi_len_t [1:0] burst_len,

    output logic [1:0][$clog2(BLOCK_DEPTH+1)-1:0] block_count,
    output logic [1:0][$clog2(BURST_DEPTH+1)-1:0] burst_count,
    output logic idle,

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

  lip_wr_if wr ();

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

  lip_out_wr #(
      .BLOCK_DEPTH(BLOCK_DEPTH),
      .BURST_DEPTH(BURST_DEPTH),
      .SAMPLES_PER_BLOCK(SAMPLES_PER_BLOCK)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .block_valid(block_valid),
      .block_data(block_data),
      .block_strobe(block_strobe),
      .burst_valid(burst_valid),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .block_count(block_count),
      .burst_count(burst_count),
      .idle(idle),
      .wr(wr)
  );

endmodule
