// Complex value times a real coefficient, each part rounded once
module lip_cmul_real
  import lip_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  cplx_t x,
    input  fp32_t w,
    output cplx_t y
);

  lip_fp_mul u_mul_re (
      .clk (clk),
      .en  (en),
      .a   (x.re),
      .b   (w),
      .prod(y.re)
  );

  lip_fp_mul u_mul_im (
      .clk (clk),
      .en  (en),
      .a   (x.im),
      .b   (w),
      .prod(y.im)
  );

endmodule
