// Eight-tap real FIR of one output sample, summed in a fixed tree
module lip_rcmc_fir
  import lip_pkg::*;
  import lip_interp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  cplx_t x   [INTERP_TAPS],
    input  fp32_t coef[INTERP_TAPS],
    output cplx_t y
);

  cplx_t product[INTERP_TAPS];

  lip_rcmc_mul u_mul (
      .clk    (clk),
      .en     (en),
      .x      (x),
      .coef   (coef),
      .product(product)
  );

  lip_rcmc_sum u_sum (
      .clk    (clk),
      .en     (en),
      .product(product),
      .y      (y)
  );

endmodule
