// Fixed adder tree over the eight tap products of one interpolation lane
module lip_rcmc_sum
  import lip_pkg::*;
  import lip_interp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  cplx_t product[INTERP_TAPS],
    output cplx_t y
);

  cplx_t pair_sum[INTERP_TAPS/2];
  cplx_t quad_sum[INTERP_TAPS/4];

  // (p0 + p1), (p2 + p3), (p4 + p5), (p6 + p7)
  for (genvar pair = 0; pair < INTERP_TAPS / 2; pair++) begin : g_pair
    lip_fp_add u_add_re (
        .clk(clk),
        .en (en),
        .a  (product[2*pair].re),
        .b  (product[2*pair+1].re),
        .sum(pair_sum[pair].re)
    );

    lip_fp_add u_add_im (
        .clk(clk),
        .en (en),
        .a  (product[2*pair].im),
        .b  (product[2*pair+1].im),
        .sum(pair_sum[pair].im)
    );
  end

  // Pairs of pairs
  for (genvar quad = 0; quad < INTERP_TAPS / 4; quad++) begin : g_quad
    lip_fp_add u_add_re (
        .clk(clk),
        .en (en),
        .a  (pair_sum[2*quad].re),
        .b  (pair_sum[2*quad+1].re),
        .sum(quad_sum[quad].re)
    );

    lip_fp_add u_add_im (
        .clk(clk),
        .en (en),
        .a  (pair_sum[2*quad].im),
        .b  (pair_sum[2*quad+1].im),
        .sum(quad_sum[quad].im)
    );
  end

  // Final sum
  lip_fp_add u_add_re (
      .clk(clk),
      .en (en),
      .a  (quad_sum[0].re),
      .b  (quad_sum[1].re),
      .sum(y.re)
  );

  lip_fp_add u_add_im (
      .clk(clk),
      .en (en),
      .a  (quad_sum[0].im),
      .b  (quad_sum[1].im),
      .sum(y.im)
  );

endmodule
