// Non-negative 2^-62 fixed point to binary32, ties to even, in three stages:
// leading zeros, normalize with the rounding decision, then round and pack
module lip_phgen_round
  import lip_pkg::*;
(
    input  logic         clk,
    input  logic  [62:0] fixed,
    output fp32_t        word
);

  localparam int FIX_W = 63;
  localparam int LZ_W = 6;

  // Leading zeros
  logic [FIX_W-1:0] fixed_q;
  logic [LZ_W-1:0] lead_zeros_q;
  logic [LZ_W-1:0] lead_zeros;
  logic zero_q;

  always_comb begin
    lead_zeros = LZ_W'(FIX_W - 1);
    for (int bit_index = 0; bit_index < FIX_W; bit_index++) begin
      if (fixed[bit_index]) lead_zeros = LZ_W'(FIX_W - 1 - bit_index);
    end
  end

  always_ff @(posedge clk) begin
    fixed_q <= fixed;
    lead_zeros_q <= lead_zeros;
    zero_q <= fixed == '0;
  end

  // Normalize and decide
  logic [FIX_W-1:0] normal;
  logic [23:0] mant_q;
  logic round_up_q;
  logic [7:0] exp_q;
  logic zero_r;

  assign normal = fixed_q << lead_zeros_q;

  always_ff @(posedge clk) begin
    mant_q <= normal[62:39];
    round_up_q <= normal[38] && ((|normal[37:0]) || normal[39]);
    exp_q <= 8'(127 - int'(lead_zeros_q));
    zero_r <= zero_q;
  end

  // Round and pack
  logic [24:0] rounded;

  assign rounded = {1'b0, mant_q} + 25'(round_up_q);

  always_ff @(posedge clk) begin
    if (zero_r) word <= FP_ZERO;
    else if (rounded[24]) word <= {1'b0, exp_q + 8'd1, rounded[23:1]};
    else word <= {1'b0, exp_q, rounded[22:0]};
  end

endmodule
