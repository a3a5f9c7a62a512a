// Binary32 multiplier with round to nearest even and subnormals read as zero.
// The 24x24 significand product is split into two 24x12 partial products in
// stage 1 and summed in stage 2. Stage 3 normalizes and decides the rounding,
// and stage 4 rounds, checks the exponent range and packs.
module lip_fp_mul
  import lip_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t prod
);

  localparam int MANT_W = 24;
  localparam int HALF_W = MANT_W / 2;
  localparam int PART_W = MANT_W + HALF_W;
  localparam int PROD_W = 2 * MANT_W;
  localparam int EXP_W = 10;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } ctl_t;

  // Stage 1: unpack and partial products
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [MANT_W-1:0] a_mant;
  logic [MANT_W-1:0] b_mant;
  ctl_t ctl_1_d;

  assign a_zero = a[30:23] == '0;
  assign b_zero = b[30:23] == '0;
  assign a_inf  = (a[30:23] == 8'hFF) && (a[22:0] == '0);
  assign b_inf  = (b[30:23] == 8'hFF) && (b[22:0] == '0);
  assign a_nan  = (a[30:23] == 8'hFF) && (a[22:0] != '0);
  assign b_nan  = (b[30:23] == 8'hFF) && (b[22:0] != '0);
  assign a_mant = {1'b1, a[22:0]};
  assign b_mant = {1'b1, b[22:0]};

  always_comb begin
    ctl_1_d.nan = a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    ctl_1_d.infinite = a_inf || b_inf;
    ctl_1_d.zero = a_zero || b_zero;
    ctl_1_d.sign = a[31] ^ b[31];
  end

  ctl_t ctl_1_q;
  logic signed [EXP_W-1:0] exp_1_q;
  logic [PART_W-1:0] part_low_1_q;
  logic [PART_W-1:0] part_high_1_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ctl_1_q <= ctl_1_d;
      exp_1_q <= EXP_W'(a[30:23]) + EXP_W'(b[30:23]) - EXP_W'(127);
      part_low_1_q <= a_mant * b_mant[HALF_W-1:0];
      part_high_1_q <= a_mant * b_mant[MANT_W-1:HALF_W];
    end
  end

  // Stage 2: sum the partial products
  ctl_t ctl_2_q;
  logic signed [EXP_W-1:0] exp_2_q;
  logic [PROD_W-1:0] prod_2_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ctl_2_q  <= ctl_1_q;
      exp_2_q  <= exp_1_q;
      prod_2_q <= PROD_W'(part_low_1_q) + {part_high_1_q, {HALF_W{1'b0}}};
    end
  end

  // Stage 3: normalize and decide the rounding
  logic prod_high;
  logic [MANT_W-1:0] mant;
  logic guard;
  logic sticky;

  assign prod_high = prod_2_q[PROD_W-1];
  assign mant = prod_high ? prod_2_q[PROD_W-1:MANT_W] : prod_2_q[PROD_W-2:MANT_W-1];
  assign guard = prod_high ? prod_2_q[MANT_W-1] : prod_2_q[MANT_W-2];
  assign sticky = prod_high ? (prod_2_q[MANT_W-2:0] != '0) : (prod_2_q[MANT_W-3:0] != '0);

  ctl_t ctl_3_q;
  logic signed [EXP_W-1:0] exp_3_q;
  logic [MANT_W-1:0] mant_3_q;
  logic round_up_3_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ctl_3_q <= ctl_2_q;
      exp_3_q <= exp_2_q + EXP_W'(prod_high);
      mant_3_q <= mant;
      round_up_3_q <= guard && (sticky || mant[0]);
    end
  end

  // Stage 4: round, range check and pack
  logic [MANT_W:0] mant_rounded;
  logic signed [EXP_W-1:0] exp_rounded;
  fp32_t result;

  assign mant_rounded = {1'b0, mant_3_q} + (MANT_W + 1)'(round_up_3_q);
  assign exp_rounded  = exp_3_q + EXP_W'(mant_rounded[MANT_W]);

  // The range is checked after rounding, so a product just below 2^-126
  // that rounds up to 2^-126 is kept
  always_comb begin
    if (ctl_3_q.nan) begin
      result = FP_QNAN;
    end else if (ctl_3_q.infinite) begin
      result = {ctl_3_q.sign, 8'hFF, 23'd0};
    end else if (ctl_3_q.zero) begin
      result = {ctl_3_q.sign, 31'd0};
    end else if (exp_rounded >= 10'sd255) begin
      result = {ctl_3_q.sign, 8'hFF, 23'd0};
    end else if (exp_rounded <= 10'sd0) begin
      result = {ctl_3_q.sign, 31'd0};
    end else begin
      result = {ctl_3_q.sign, exp_rounded[7:0], mant_rounded[MANT_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (en) prod <= result;
  end

endmodule
