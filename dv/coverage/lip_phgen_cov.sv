// Cover points of the geometry engine
module lip_phgen_geo_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [31:0] dc_frac,
    input logic [ 7:0] dc_ambig
);

  // Centroid within 0.05 PRF of either band edge
  localparam logic signed [31:0] EDGE = 32'sh7333_3333;

  phgen_centroid_high_ambiguous: cover property (@(posedge clk) disable iff (!rst_n)
      start && dc_ambig != '0 && $signed(dc_frac) >= EDGE);
  phgen_centroid_low_ambiguous: cover property (@(posedge clk) disable iff (!rst_n)
      start && dc_ambig != '0 && $signed(dc_frac) <= -EDGE);

endmodule

bind lip_phgen_geo lip_phgen_geo_cov u_geo_cov (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .dc_frac(dc_frac),
    .dc_ambig(dc_ambig)
);
