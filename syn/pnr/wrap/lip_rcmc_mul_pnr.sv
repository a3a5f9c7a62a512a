// Tap multipliers of one lip_rcmc interpolation lane, for the layout flow
module lip_rcmc_mul_pnr
  import lip_pkg::*;
  import lip_interp_pkg::*;
#(
    parameter int TAPS = INTERP_TAPS
) (
    input logic clk,
    input logic en,
    input cplx_t [TAPS-1:0] x,
    input fp32_t [TAPS-1:0] coef,
    output cplx_t [TAPS-1:0] product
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
