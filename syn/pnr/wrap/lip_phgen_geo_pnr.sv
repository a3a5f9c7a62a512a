// One lip_phgen geometry engine, for the layout flow
module lip_phgen_geo_pnr
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input index_t bin,
    input log2n_t log2_np,
    input logic [31:0] beta,
    input logic [31:0] dc_frac,
    input logic [7:0] dc_ambig,
    input logic [63:0] phase0,
    input logic [63:0] phase1,
    input logic [63:0] cell0,
    output logic done,
    output index_t win_idx,
    output logic [63:0] phase_start,
    output logic [63:0] phase_slope,
    output logic [95:0] shift_start,
    output logic [63:0] shift_slope,
    output logic [63:0] x_out,
    output logic [64:0] root_out
);

  lip_phgen_geo u_geo (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .bin(bin),
      .log2_np(log2_np),
      .beta(beta),
      .dc_frac(dc_frac),
      .dc_ambig(dc_ambig),
      .phase0(phase0),
      .phase1(phase1),
      .cell0(cell0),
      .done(done),
      .win_idx(win_idx),
      .phase_start(phase_start),
      .phase_slope(phase_slope),
      .shift_start(shift_start),
      .shift_slope(shift_slope),
      .x_out(x_out),
      .root_out(root_out)
  );

endmodule
