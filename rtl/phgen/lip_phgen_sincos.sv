// Phase to binary32 phasor (cos, sin) of 2*pi*phase/2^32. The phase is folded
// into the first octant, a 513-point table gives the nearest lower point, and
// a Taylor correction in 2^-62 fixed point is rounded once to binary32. The
// pipeline has no stall and a fixed latency of SINCOS_LAT cycles.
module lip_phgen_sincos
  import lip_pkg::*;
  import lip_sincos_pkg::*;
(
    input  logic         clk,
    input  logic  [31:0] phase,
    output cplx_t        phasor
);

  localparam int MUL_LAT = 3;
  localparam int FIX_W = 63;
  localparam int SINCOS_FOLD_DELAY = 20;

  // Fold into the first octant
  logic [ 2:0] octant_q;
  logic [ 9:0] point_q;
  logic [19:0] residue_q;
  logic [29:0] folded;

  assign folded = phase[29] ? 30'(30'h2000_0000 - 30'(phase[28:0])) : 30'(phase[28:0]);

  always_ff @(posedge clk) begin
    octant_q  <= phase[31:29];
    point_q   <= folded[29:20];
    residue_q <= folded[19:0];
  end

  // Table point
  logic [SC_W-1:0] cos_point_q;
  logic [SC_W-1:0] sin_point_q;

  always_ff @(posedge clk) begin
    cos_point_q <= SC_COS[point_q];
    sin_point_q <= SC_SIN[point_q];
  end

  // Residual angle, epsilon * 2^72
  /* verilator lint_off UNUSEDSIGNAL */
  logic [62:0] angle_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [52:0] angle_fine;
  logic [30:0] angle_coarse;

  lip_phgen_mul #(
      .A_W(20),
      .B_W(43)
  ) u_mul_angle (
      .clk (clk),
      .a   (residue_q),
      .b   (SC_ANGLE),
      .prod(angle_full)
  );

  assign angle_fine   = angle_full[62:10];
  assign angle_coarse = angle_full[62:32];

  // epsilon^2 / 2
  /* verilator lint_off UNUSEDSIGNAL */
  logic [61:0] square;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [42:0] half_square;

  lip_phgen_mul #(
      .A_W(31),
      .B_W(31)
  ) u_mul_square (
      .clk (clk),
      .a   (angle_coarse),
      .b   (angle_coarse),
      .prod(square)
  );

  assign half_square = square[61:19];

  // epsilon^3 / 6
  /* verilator lint_off UNUSEDSIGNAL */
  logic [74:0] third_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [42:0] third;
  logic [30:0] angle_coarse_d;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [73:0] cube_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [33:0] cube;

  lip_phgen_mul #(
      .A_W(43),
      .B_W(32)
  ) u_mul_third (
      .clk (clk),
      .a   (half_square),
      .b   (SC_THIRD),
      .prod(third_full)
  );

  assign third = third_full[74:32];

  lip_delay #(
      .WIDTH (31),
      .LENGTH(2 * MUL_LAT)
  ) u_delay_coarse (
      .clk(clk),
      .in (angle_coarse),
      .out(angle_coarse_d)
  );

  lip_phgen_mul #(
      .A_W(43),
      .B_W(31)
  ) u_mul_cube (
      .clk (clk),
      .a   (third),
      .b   (angle_coarse_d),
      .prod(cube_full)
  );

  assign cube = cube_full[73:40];

  // sin(epsilon)
  logic [52:0] angle_fine_d;
  logic [52:0] sin_residue_q;

  lip_delay #(
      .WIDTH (53),
      .LENGTH(3 * MUL_LAT)
  ) u_delay_fine (
      .clk(clk),
      .in (angle_fine),
      .out(angle_fine_d)
  );

  always_ff @(posedge clk) sin_residue_q <= angle_fine_d - 53'(cube);

  // Table point times cos(epsilon)
  logic [SC_W-1:0] cos_point_a;
  logic [SC_W-1:0] sin_point_a;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [83:0] cos_half_full;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [83:0] sin_half_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FIX_W-1:0] cos_base_q;
  logic [FIX_W-1:0] sin_base_q;
  logic [SC_W-1:0] cos_point_b;
  logic [SC_W-1:0] sin_point_b;

  lip_delay #(
      .WIDTH (2 * SC_W),
      .LENGTH(2 * MUL_LAT - 1)
  ) u_delay_point_a (
      .clk(clk),
      .in ({cos_point_q, sin_point_q}),
      .out({cos_point_a, sin_point_a})
  );

  lip_phgen_mul #(
      .A_W(43),
      .B_W(41)
  ) u_mul_cos_half (
      .clk (clk),
      .a   (half_square),
      .b   (cos_point_a),
      .prod(cos_half_full)
  );

  lip_phgen_mul #(
      .A_W(43),
      .B_W(41)
  ) u_mul_sin_half (
      .clk (clk),
      .a   (half_square),
      .b   (sin_point_a),
      .prod(sin_half_full)
  );

  lip_delay #(
      .WIDTH (2 * SC_W),
      .LENGTH(MUL_LAT)
  ) u_delay_point_b (
      .clk(clk),
      .in ({cos_point_a, sin_point_a}),
      .out({cos_point_b, sin_point_b})
  );

  always_ff @(posedge clk) begin
    cos_base_q <= (FIX_W'(cos_point_b) << 22) - FIX_W'(cos_half_full[83:40]);
    sin_base_q <= (FIX_W'(sin_point_b) << 22) - FIX_W'(sin_half_full[83:40]);
  end

  // Table point times sin(epsilon)
  logic [SC_W-1:0] cos_point_c;
  logic [SC_W-1:0] sin_point_c;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [93:0] cos_sin_full;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [93:0] sin_sin_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FIX_W-1:0] cos_base_d;
  logic [FIX_W-1:0] sin_base_d;
  logic [FIX_W-1:0] cos_fix_q;
  logic [FIX_W-1:0] sin_fix_q;

  lip_delay #(
      .WIDTH (2 * SC_W),
      .LENGTH(MUL_LAT + 1)
  ) u_delay_point_c (
      .clk(clk),
      .in ({cos_point_b, sin_point_b}),
      .out({cos_point_c, sin_point_c})
  );

  lip_phgen_mul #(
      .A_W(53),
      .B_W(41)
  ) u_mul_cos_sin (
      .clk (clk),
      .a   (sin_residue_q),
      .b   (cos_point_c),
      .prod(cos_sin_full)
  );

  lip_phgen_mul #(
      .A_W(53),
      .B_W(41)
  ) u_mul_sin_sin (
      .clk (clk),
      .a   (sin_residue_q),
      .b   (sin_point_c),
      .prod(sin_sin_full)
  );

  lip_delay #(
      .WIDTH (2 * FIX_W),
      .LENGTH(MUL_LAT + 3)
  ) u_delay_base (
      .clk(clk),
      .in ({cos_base_q, sin_base_q}),
      .out({cos_base_d, sin_base_d})
  );

  always_ff @(posedge clk) begin
    sin_fix_q <= sin_base_d + FIX_W'(cos_sin_full[93:40]);
    cos_fix_q <= cos_base_d - FIX_W'(sin_sin_full[93:40]);
  end

  // Round both to binary32
  fp32_t cos_word;
  fp32_t sin_word;

  lip_phgen_round u_round_cos (
      .clk  (clk),
      .fixed(cos_fix_q),
      .word (cos_word)
  );

  lip_phgen_round u_round_sin (
      .clk  (clk),
      .fixed(sin_fix_q),
      .word (sin_word)
  );

  // Unfold
  logic [2:0] octant_d;
  fp32_t cos_neg;
  fp32_t sin_neg;

  lip_delay #(
      .WIDTH (3),
      .LENGTH(SINCOS_FOLD_DELAY)
  ) u_delay_octant (
      .clk(clk),
      .in (octant_q),
      .out(octant_d)
  );

  assign cos_neg = (cos_word == FP_ZERO) ? FP_ZERO : {1'b1, cos_word[30:0]};
  assign sin_neg = (sin_word == FP_ZERO) ? FP_ZERO : {1'b1, sin_word[30:0]};

  always_ff @(posedge clk) begin
    unique case (octant_d)
      3'd0: phasor <= '{re: cos_word, im: sin_word};
      3'd1: phasor <= '{re: sin_word, im: cos_word};
      3'd2: phasor <= '{re: sin_neg, im: cos_word};
      3'd3: phasor <= '{re: cos_neg, im: sin_word};
      3'd4: phasor <= '{re: cos_neg, im: sin_neg};
      3'd5: phasor <= '{re: sin_neg, im: cos_neg};
      3'd6: phasor <= '{re: sin_word, im: cos_neg};
      default: phasor <= '{re: cos_word, im: sin_neg};
    endcase
  end

endmodule
