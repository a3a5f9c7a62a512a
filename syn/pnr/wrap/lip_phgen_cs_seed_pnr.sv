// The seed program of one CS geometry engine, for the layout flow
module lip_phgen_cs_seed_pnr
  import lip_pkg::*;
  import lip_phgen_cs_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  log2n_t            log2_nr,
    input  count_t            chirp_len,
    input  logic       [63:0] chirp_a,
    input  logic       [63:0] phase0,
    input  logic       [63:0] phase1,
    input  logic       [63:0] cell0,
    input  logic       [63:0] eref,
    input  logic       [63:0] sref,
    input  logic       [63:0] cellref,
    input  logic       [63:0] g_word,
    input  logic       [63:0] w_word,
    input  logic              geo_done,
    input  index_t            geo_win_idx,
    input  logic       [63:0] geo_x,
    input  logic       [64:0] geo_root,
    input  logic       [63:0] geo_s,
    output logic [SEED_W-1:0] mul_a,
    output logic [SEED_W-1:0] mul_b,
    input  logic [SEED_W-1:0] mul_prod,
    output logic              done,
    output seeds_t            seeds
);

  lip_phgen_cs_seed u_seed (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .log2_nr    (log2_nr),
      .chirp_len  (chirp_len),
      .chirp_a    (chirp_a),
      .phase0     (phase0),
      .phase1     (phase1),
      .cell0      (cell0),
      .eref       (eref),
      .sref       (sref),
      .cellref    (cellref),
      .g_word     (g_word),
      .w_word     (w_word),
      .geo_done   (geo_done),
      .geo_win_idx(geo_win_idx),
      .geo_x      (geo_x),
      .geo_root   (geo_root),
      .geo_s      (geo_s),
      .mul_a      (mul_a),
      .mul_b      (mul_b),
      .mul_prod   (mul_prod),
      .done       (done),
      .seeds      (seeds)
  );

endmodule
