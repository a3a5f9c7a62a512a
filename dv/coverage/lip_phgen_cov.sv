// Cover points of lip_phgen and its geometry engines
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

// Geometry ahead of the streams
module lip_phgen_ahead_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_full
);

  phgen_geo_two_groups_ahead: cover property (@(posedge clk) disable iff (!rst_n)
      bank_full == 2'b11);

endmodule

bind lip_phgen lip_phgen_ahead_cov u_ahead_cov (
    .clk(clk),
    .rst_n(unit_rst_n),
    .bank_full(bank_full)
);

module lip_phgen_cs_ahead_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       slot_full,
    input logic [2:0] seed_in_ready
);

  phgen_cs_seeds_wait_for_room: cover property (@(posedge clk) disable iff (!rst_n)
      slot_full && !(&seed_in_ready));

endmodule

bind lip_phgen_cs lip_phgen_cs_ahead_cov u_ahead_cov (
    .clk(clk),
    .rst_n(engine_rst_n),
    .slot_full(slot_full),
    .seed_in_ready(seed_in_ready)
);
