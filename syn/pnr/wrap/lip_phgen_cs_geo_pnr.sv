// One CS geometry engine with flat ports, for the layout flow and synth-phgen-cs
module lip_phgen_cs_geo_pnr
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

  lip_phgen_cs_geo u_geo (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .bin      (bin),
      .log2_np  (log2_np),
      .log2_nr  (log2_nr),
      .chirp_len(chirp_len),
      .chirp_a  (chirp_a),
      .beta     (beta),
      .dc_frac  (dc_frac),
      .dc_ambig (dc_ambig),
      .phase0   (phase0),
      .phase1   (phase1),
      .cell0    (cell0),
      .eref     (eref),
      .sref     (sref),
      .cellref  (cellref),
      .g_word   (g_word),
      .w_word   (w_word),
      .done     (done),
      .seeds    (seeds)
  );

endmodule
