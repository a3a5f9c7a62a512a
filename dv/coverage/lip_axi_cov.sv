// Cover points of the memory port responses
module lip_axi_resp_cov (
    input logic clk,
    input logic rst_n,
    input logic read_error,
    input logic write_error,
    input logic ingest_error
);

  axi_read_error: cover property (@(posedge clk) disable iff (!rst_n) read_error);
  axi_write_error: cover property (@(posedge clk) disable iff (!rst_n) write_error);
  axi_ingest_write_error: cover property (@(posedge clk) disable iff (!rst_n) ingest_error);

endmodule

bind lip_axi_resp lip_axi_resp_cov u_resp_cov (
    .clk(clk),
    .rst_n(rst_n),
    .read_error(rd_fail),
    .write_error(wr_fail != '0),
    .ingest_error(bresp != RESP_OKAY && (b_hit[SRC_INGEST0] || b_hit[SRC_INGEST1]))
);
