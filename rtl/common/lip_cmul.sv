// Complex multiply y = x * w with four rounded products and two rounded sums.
// The b*d product enters its adder with the sign flipped, which is the
// subtraction of the arithmetic spec, also for zeros and NaNs.
module lip_cmul
  import lip_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  cplx_t x,
    input  cplx_t w,
    output cplx_t y
);

  fp32_t prod_ac;
  fp32_t prod_bd;
  fp32_t prod_ad;
  fp32_t prod_bc;

  // Products
  lip_fp_mul u_mul_ac (
      .clk (clk),
      .en  (en),
      .a   (x.re),
      .b   (w.re),
      .prod(prod_ac)
  );

  lip_fp_mul u_mul_bd (
      .clk (clk),
      .en  (en),
      .a   (x.im),
      .b   (w.im),
      .prod(prod_bd)
  );

  lip_fp_mul u_mul_ad (
      .clk (clk),
      .en  (en),
      .a   (x.re),
      .b   (w.im),
      .prod(prod_ad)
  );

  lip_fp_mul u_mul_bc (
      .clk (clk),
      .en  (en),
      .a   (x.im),
      .b   (w.re),
      .prod(prod_bc)
  );

  // Sums
  lip_fp_add u_add_re (
      .clk(clk),
      .en (en),
      .a  (prod_ac),
      .b  ({~prod_bd[31], prod_bd[30:0]}),
      .sum(y.re)
  );

  lip_fp_add u_add_im (
      .clk(clk),
      .en (en),
      .a  (prod_ad),
      .b  (prod_bc),
      .sum(y.im)
  );

endmodule
