// Raw sample to complex binary32. I sits in bits 15:0 and Q in bits 31:16,
// both two's complement, and every int16 converts exactly. Stage 1 takes the
// magnitude and counts its leading zeros, stage 2 shifts and packs.
module lip_i2f
  import lip_pkg::*;
(
    input  logic         clk,
    input  logic         en,
    input  logic  [31:0] raw,
    output cplx_t        y
);

  localparam int INT_W = 16;
  localparam int LZ_W = $clog2(INT_W + 1);

  logic [1:0][INT_W-1:0] part;
  logic [1:0] sign_d;
  logic [1:0][INT_W-1:0] mag_d;
  logic [1:0][LZ_W-1:0] lead_zeros_d;

  assign part = raw;

  // Stage 1: magnitude and leading zeros
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      sign_d[p] = part[p][INT_W-1];
      mag_d[p] = sign_d[p] ? INT_W'(-part[p]) : part[p];
      lead_zeros_d[p] = LZ_W'(INT_W);
      for (int i = 0; i < INT_W; i++) begin
        if (mag_d[p][i]) lead_zeros_d[p] = LZ_W'(INT_W - 1 - i);
      end
    end
  end

  logic [1:0] sign_q;
  logic [1:0][INT_W-1:0] mag_q;
  logic [1:0][LZ_W-1:0] lead_zeros_q;

  always_ff @(posedge clk) begin
    if (en) begin
      sign_q <= sign_d;
      mag_q <= mag_d;
      lead_zeros_q <= lead_zeros_d;
    end
  end

  // Stage 2: normalize and pack
  logic [1:0][INT_W-1:0] norm;
  fp32_t [1:0] value;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      norm[p] = mag_q[p] << lead_zeros_q[p];
      if (mag_q[p] == '0) begin
        value[p] = FP_ZERO;
      end else begin
        value[p] = {sign_q[p], 8'(127 + INT_W - 1) - 8'(lead_zeros_q[p]), norm[p][INT_W-2:0], 8'd0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      y.re <= value[0];
      y.im <= value[1];
    end
  end

endmodule
