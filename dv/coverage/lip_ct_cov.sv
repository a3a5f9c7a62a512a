// Cover points of the corner-turn reader
module lip_ct_rd_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [8:0] reads_in_flight,
    input logic       stop
);

  ct_reads_128: cover property (@(posedge clk) disable iff (!rst_n) reads_in_flight >= 9'd128);
  ct_stop_128: cover property (@(posedge clk) disable iff (!rst_n)
      stop && reads_in_flight >= 9'd128);
  ct_reset_with_reads: cover property (@(posedge clk) !rst_n && reads_in_flight != '0);

endmodule

bind lip_ct_rd lip_ct_rd_cov u_rd_cov (
    .clk(clk),
    .rst_n(rst_n),
    .reads_in_flight(reads_in_flight),
    .stop(stop)
);
