// Binary32 to uint16: round to nearest even, and clamp to 0 .. 65535 with a
// saturation flag. A NaN gives 65535 and saturates. Two register stages.
module lip_out_u16
  import lip_pkg::*;
(
    input logic clk,
    input fp32_t value,
    output logic [15:0] result,
    output logic saturated
);

  localparam int MANT_W = 24;
  localparam int BIAS = 127;
  // Shifts of the 24-bit significand that leave the integer part
  localparam int SHIFT_ZERO = MANT_W - 1;
  localparam int SHIFT_W = 5;

  // Stage 1: classify and align
  logic sign;
  logic [7:0] exponent;
  logic [MANT_W-1:0] significand;
  logic [SHIFT_W-1:0] shift;
  logic [MANT_W+1:0] extended;
  logic [MANT_W+1:0] aligned;
  logic [MANT_W+1:0] dropped;

  logic sign_q;
  logic nan_q;
  logic high_q;
  logic zero_q;
  logic [16:0] integer_q;
  logic round_q;
  logic sticky_q;

  assign sign = value[31];
  assign exponent = value[30:23];
  assign significand = {1'b1, value[22:0]};

  // Values of 2^16 and above saturate, values below 1/4 round to zero, and
  // anything between keeps a 17-bit integer part, a round bit and a sticky
  // bit after the shift.
  assign shift = SHIFT_W'(BIAS + SHIFT_ZERO - int'(exponent));
  assign extended = {significand, 2'b00};
  assign aligned = extended >> shift;
  assign dropped = extended & (((MANT_W + 2)'(1) << shift) - (MANT_W + 2)'(1));

  always_ff @(posedge clk) begin
    sign_q <= sign;
    nan_q <= exponent == 8'hFF && value[22:0] != '0;
    high_q <= int'(exponent) >= BIAS + 16;
    zero_q <= int'(exponent) < BIAS - 2;
    integer_q <= 17'(aligned >> 2);
    round_q <= aligned[1];
    sticky_q <= aligned[0] || dropped != '0;
  end

  // Stage 2: round and clamp
  logic [16:0] rounded;
  logic [15:0] magnitude;
  logic over;

  assign rounded = integer_q + 17'(round_q && (sticky_q || integer_q[0]));
  assign over = high_q || rounded[16];
  assign magnitude = over ? 16'hFFFF : rounded[15:0];

  always_ff @(posedge clk) begin
    if (nan_q) begin
      result <= 16'hFFFF;
      saturated <= 1'b1;
    end else if (zero_q) begin
      result <= '0;
      saturated <= 1'b0;
    end else if (sign_q) begin
      result <= '0;
      saturated <= over || rounded != '0;
    end else begin
      result <= magnitude;
      saturated <= over;
    end
  end

endmodule
