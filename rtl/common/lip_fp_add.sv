// Binary32 adder with round to nearest even and subnormals read as zero.
// Stage 1 orders the operands by magnitude, stage 2 aligns the smaller one,
// stage 3 adds and counts leading zeros, and stage 4 normalizes, rounds and
// packs. Every stage loads on en, and the data registers are not reset.
module lip_fp_add
  import lip_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t sum
);

  localparam int MANT_W = 24;
  localparam int EXT_W = MANT_W + 3;
  localparam int SUM_W = EXT_W + 1;
  localparam int SHIFT_W = $clog2(EXT_W + 1);
  localparam int EXP_W = 10;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic sign;
    logic zero_sign;
    logic [7:0] exp;
  } ctl_t;

  // Stage 1: unpack and order
  logic a_sign;
  logic b_sign;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic [30:0] a_mag;
  logic [30:0] b_mag;
  logic swap;
  logic [30:0] big_mag;
  logic [30:0] small_mag;
  logic [7:0] exp_diff;
  ctl_t ctl_1_d;

  assign a_sign = a[31];
  assign b_sign = b[31];
  assign a_nan = (a[30:23] == 8'hFF) && (a[22:0] != '0);
  assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != '0);
  assign a_inf = (a[30:23] == 8'hFF) && (a[22:0] == '0);
  assign b_inf = (b[30:23] == 8'hFF) && (b[22:0] == '0);

  // A subnormal operand is read as a zero of the same sign
  assign a_mag = (a[30:23] == '0) ? '0 : a[30:0];
  assign b_mag = (b[30:23] == '0) ? '0 : b[30:0];

  assign swap = b_mag > a_mag;
  assign big_mag = swap ? b_mag : a_mag;
  assign small_mag = swap ? a_mag : b_mag;
  assign exp_diff = big_mag[30:23] - small_mag[30:23];

  always_comb begin
    ctl_1_d.nan = a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
    ctl_1_d.infinite = a_inf || b_inf;
    ctl_1_d.sign = swap ? b_sign : a_sign;
    ctl_1_d.zero_sign = a_sign && b_sign;
    ctl_1_d.exp = big_mag[30:23];
  end

  ctl_t ctl_1_q;
  logic eff_sub_1_q;
  logic [MANT_W-1:0] big_mant_1_q;
  logic [MANT_W-1:0] small_mant_1_q;
  logic [SHIFT_W-1:0] shift_1_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ctl_1_q <= ctl_1_d;
      eff_sub_1_q <= a_sign != b_sign;
      big_mant_1_q <= {big_mag[30:23] != '0, big_mag[22:0]};
      small_mant_1_q <= {small_mag[30:23] != '0, small_mag[22:0]};
      shift_1_q <= (exp_diff > 8'(EXT_W)) ? SHIFT_W'(EXT_W) : exp_diff[SHIFT_W-1:0];
    end
  end

  // Stage 2: align with guard, round and sticky bits
  logic [2*EXT_W-1:0] align_wide;
  logic [  EXT_W-1:0] small_aligned;

  assign align_wide = {small_mant_1_q, 3'b000, {EXT_W{1'b0}}} >> shift_1_q;
  assign small_aligned = {
    align_wide[2*EXT_W-1:EXT_W+1], align_wide[EXT_W] | (align_wide[EXT_W-1:0] != '0)
  };

  ctl_t ctl_2_q;
  logic eff_sub_2_q;
  logic [MANT_W-1:0] big_mant_2_q;
  logic [EXT_W-1:0] small_ext_2_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ctl_2_q <= ctl_1_q;
      eff_sub_2_q <= eff_sub_1_q;
      big_mant_2_q <= big_mant_1_q;
      small_ext_2_q <= small_aligned;
    end
  end

  // Stage 3: add and count leading zeros
  logic [  SUM_W-1:0] big_ext;
  logic [  SUM_W-1:0] sum_raw;
  logic [SHIFT_W-1:0] lead_zeros;

  assign big_ext = {1'b0, big_mant_2_q, 3'b000};
  assign sum_raw = eff_sub_2_q ? big_ext - {1'b0, small_ext_2_q} : big_ext + {1'b0, small_ext_2_q};

  always_comb begin
    lead_zeros = SHIFT_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (sum_raw[i]) lead_zeros = SHIFT_W'(SUM_W - 1 - i);
    end
  end

  ctl_t ctl_3_q;
  logic [SUM_W-1:0] sum_3_q;
  logic [SHIFT_W-1:0] lead_zeros_3_q;

  always_ff @(posedge clk) begin
    if (en) begin
      ctl_3_q <= ctl_2_q;
      sum_3_q <= sum_raw;
      lead_zeros_3_q <= lead_zeros;
    end
  end

  // Stage 4: normalize, round and pack
  logic [SUM_W-1:0] sum_norm;
  logic [MANT_W-1:0] mant;
  logic guard;
  logic sticky;
  logic round_up;
  logic [MANT_W:0] mant_rounded;
  logic signed [EXP_W-1:0] exp_norm;
  logic signed [EXP_W-1:0] exp_rounded;
  fp32_t result;

  assign sum_norm = sum_3_q << lead_zeros_3_q;
  assign mant = sum_norm[SUM_W-1:SUM_W-MANT_W];
  assign guard = sum_norm[SUM_W-MANT_W-1];
  assign sticky = sum_norm[SUM_W-MANT_W-2:0] != '0;
  assign round_up = guard && (sticky || mant[0]);
  assign mant_rounded = {1'b0, mant} + (MANT_W + 1)'(round_up);
  assign exp_norm = EXP_W'(ctl_3_q.exp) + EXP_W'(1) - EXP_W'(lead_zeros_3_q);
  assign exp_rounded = exp_norm + EXP_W'(mant_rounded[MANT_W]);

  always_comb begin
    if (ctl_3_q.nan) begin
      result = FP_QNAN;
    end else if (ctl_3_q.infinite) begin
      result = {ctl_3_q.sign, 8'hFF, 23'd0};
    end else if (sum_3_q == '0) begin
      result = {ctl_3_q.zero_sign, 31'd0};
    end else if (exp_rounded >= 10'sd255) begin
      result = {ctl_3_q.sign, 8'hFF, 23'd0};
    end else if (exp_rounded <= 10'sd0) begin
      result = {ctl_3_q.sign, 31'd0};
    end else begin
      // A carry out of the rounding leaves the fraction bits all zero
      result = {ctl_3_q.sign, exp_rounded[7:0], mant_rounded[MANT_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (en) sum <= result;
  end

endmodule
