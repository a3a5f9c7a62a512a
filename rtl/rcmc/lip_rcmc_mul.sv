// Tap multipliers of one interpolation lane
module lip_rcmc_mul
  import lip_pkg::*;
  import lip_interp_pkg::*;
#(
    parameter int TAPS = INTERP_TAPS
) (
    input  logic  clk,
    input  logic  en,
    input  cplx_t x      [TAPS],
    input  fp32_t coef   [TAPS],
    output cplx_t product[TAPS]
);

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    lip_cmul_real u_mul (
        .clk(clk),
        .en (en),
        .x  (x[tap]),
        .w  (coef[tap]),
        .y  (product[tap])
    );
  end

endmodule
