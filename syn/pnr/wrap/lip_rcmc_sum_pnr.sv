// Adder tree of one lip_rcmc interpolation lane with packed ports, for the layout flow
module lip_rcmc_sum_pnr
  import lip_pkg::*;
  import lip_interp_pkg::*;
(
    input logic clk,
    input logic en,
    input cplx_t [INTERP_TAPS-1:0] product,
    output cplx_t y
);

  cplx_t tap_product[INTERP_TAPS];

  for (genvar tap = 0; tap < INTERP_TAPS; tap++) begin : g_tap
    assign tap_product[tap] = product[tap];
  end

  lip_rcmc_sum u_sum (
      .clk(clk),
      .en(en),
      .product(tap_product),
      .y(y)
  );

endmodule
