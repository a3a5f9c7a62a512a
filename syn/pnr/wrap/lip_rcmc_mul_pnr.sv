// Tap multipliers of one lip_rcmc interpolation lane with packed ports, for the layout flow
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

  cplx_t tap_data[TAPS];
  fp32_t tap_coef[TAPS];
  cplx_t tap_product[TAPS];

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    assign tap_data[tap] = x[tap];
    assign tap_coef[tap] = coef[tap];
    assign product[tap]  = tap_product[tap];
  end

  lip_rcmc_mul #(
      .TAPS(TAPS)
  ) u_mul (
      .clk(clk),
      .en(en),
      .x(tap_data),
      .coef(tap_coef),
      .product(tap_product)
  );

endmodule
