// Per-bin recurrence seeds of the chirp scaling phases
package lip_phgen_cs_pkg;
  import lip_pkg::*;

  // Values and products of the seed program
  localparam int SEED_W = 150;

  typedef struct packed {
    index_t win_idx;
    logic [63:0] phase1;
    logic [63:0] step1;
    logic [63:0] second1;
    logic [63:0] step2_low;
    logic [63:0] phase2_high;
    logic [63:0] step2_high;
    logic [63:0] second2;
    logic [63:0] phase3;
    logic [63:0] step3;
    logic [63:0] second3;
  } seeds_t;

endpackage
