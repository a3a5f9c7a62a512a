// Geometry engine of one Doppler bin for chirp scaling, as three parts: bin
// geometry, seed program and the program's wide multiplier
module lip_phgen_cs_geo
  import lip_pkg::*;
  import lip_phgen_cs_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  index_t         bin,
    input  log2n_t         log2_np,
    input  log2n_t         log2_nr,
    input  count_t         chirp_len,
    input  logic    [63:0] chirp_a,
    input  logic    [31:0] beta,
    input  logic    [31:0] dc_frac,
    input  logic    [ 7:0] dc_ambig,
    input  logic    [63:0] phase0,
    input  logic    [63:0] phase1,
    input  logic    [63:0] cell0,
    input  logic    [63:0] eref,
    input  logic    [63:0] sref,
    input  logic    [63:0] cellref,
    input  logic    [63:0] g_word,
    input  logic    [63:0] w_word,
    output logic           done,
    output seeds_t         seeds
);

  // Bin geometry
  logic geo_done;
  index_t geo_win_idx;
  logic [63:0] geo_s;
  logic [63:0] geo_x;
  logic [64:0] geo_root;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] geo_phase_start;
  logic [63:0] geo_phase_slope;
  logic [95:0] geo_shift_start;
  /* verilator lint_on UNUSEDSIGNAL */

  lip_phgen_geo u_geo (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .bin        (bin),
      .log2_np    (log2_np),
      .beta       (beta),
      .dc_frac    (dc_frac),
      .dc_ambig   (dc_ambig),
      .phase0     (64'd0),
      .phase1     (64'd0),
      .cell0      (64'd0),
      .done       (geo_done),
      .win_idx    (geo_win_idx),
      .phase_start(geo_phase_start),
      .phase_slope(geo_phase_slope),
      .shift_start(geo_shift_start),
      .shift_slope(geo_s),
      .x_out      (geo_x),
      .root_out   (geo_root)
  );

  // Seed program
  logic [SEED_W-1:0] mul_a;
  logic [SEED_W-1:0] mul_b;
  logic [SEED_W-1:0] mul_prod;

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

  // Wide multiplier
  lip_phgen_cs_mul #(
      .W(SEED_W)
  ) u_mul (
      .clk (clk),
      .a   (mul_a),
      .b   (mul_b),
      .prod(mul_prod)
  );

endmodule
