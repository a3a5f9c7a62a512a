// One lip_rcmc interpolation lane with packed tap ports, for the layout flow
module lip_rcmc_lane_pnr
  import lip_pkg::*;
  import lip_interp_pkg::*;
(
    input logic clk,
    input logic en,
    input cplx_t [INTERP_TAPS-1:0] x,
    input fp32_t [INTERP_TAPS-1:0] coef,
    output cplx_t y
);

  cplx_t tap_data[INTERP_TAPS];
  fp32_t tap_coef[INTERP_TAPS];

  for (genvar tap = 0; tap < INTERP_TAPS; tap++) begin : g_tap
    assign tap_data[tap] = x[tap];
    assign tap_coef[tap] = coef[tap];
  end

  lip_rcmc_fir u_fir (
      .clk(clk),
      .en(en),
      .x(tap_data),
      .coef(tap_coef),
      .y(y)
  );

endmodule
