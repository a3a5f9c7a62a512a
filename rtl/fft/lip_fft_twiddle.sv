// Twiddle factor for the multiplier after BF2II stage M. The exponent
// q*(k1 + 2*k2) of W_4h is split into quadrant and octant, one eighth of the
// wave is read from two small ROMs, and symmetry gives the rest. The output
// belongs to the element that reaches the multiplier TWIDDLE_LAT ticks after
// its position is presented.
module lip_fft_twiddle
  import lip_pkg::*;
  import lip_fft_pkg::*;
  import lip_twiddle_pkg::*;
#(
    parameter int LOG2_N = 14,
    parameter int M = 2,
    parameter int INDEX_W = LOG2_N + 1
) (
    input  logic                clk,
    input  logic                en,
    input  logic  [INDEX_W-1:0] position,
    input  logic                inverse,
    output cplx_t               w
);

  localparam int SPAN = 1 << M;
  localparam int OCTANT = SPAN / 2;
  localparam int SHIFT = TWIDDLE_LOG2_SIZE - 2 - M;
  localparam int EXP_W = M + 2;

  function automatic fp32_t negate(fp32_t value);
    return {~value[31], value[30:0]};
  endfunction

  // Exponent
  logic k1;
  logic k2;
  logic [EXP_W-1:0] q;
  logic [EXP_W-1:0] exponent_d;
  logic [EXP_W-1:0] exponent_q;

  if (M + 1 < INDEX_W) begin : g_k1
    assign k1 = position[M+1];
  end else begin : g_no_k1
    assign k1 = 1'b0;
  end

  assign k2 = position[M];
  assign q  = EXP_W'(position[M-1:0]);

  always_comb begin
    case ({
      k2, k1
    })
      2'b01:   exponent_d = q;
      2'b10:   exponent_d = q << 1;
      2'b11:   exponent_d = q + (q << 1);
      default: exponent_d = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) exponent_q <= exponent_d;
  end

  // Quadrant and octant
  logic [1:0] quadrant;
  logic [M-1:0] residue;
  logic swap;
  logic [1:0] quadrant_q2;
  logic swap_q2;
  logic zero_q2;
  logic [M-1:0] octant_q2;

  assign quadrant = exponent_q[M+1:M];
  assign residue = exponent_q[M-1:0];
  assign swap = residue > M'(OCTANT);

  always_ff @(posedge clk) begin
    if (en) begin
      quadrant_q2 <= quadrant;
      swap_q2 <= swap;
      zero_q2 <= residue == '0;
      octant_q2 <= swap ? M'(SPAN) - residue : residue;
    end
  end

  // ROM
  fp32_t cos_rom[OCTANT+1];
  fp32_t sin_rom[OCTANT+1];
  fp32_t cos_q3;
  fp32_t sin_q3;
  logic [1:0] quadrant_q3;
  logic swap_q3;
  logic zero_q3;

  for (genvar u = 0; u <= OCTANT; u++) begin : g_rom
    assign cos_rom[u] = TWIDDLE_COS_QUARTER[u<<SHIFT];
    assign sin_rom[u] = TWIDDLE_COS_QUARTER[TWIDDLE_QUARTER-(u<<SHIFT)];
  end

  always_ff @(posedge clk) begin
    if (en) begin
      cos_q3 <= cos_rom[octant_q2];
      sin_q3 <= sin_rom[octant_q2];
      quadrant_q3 <= quadrant_q2;
      swap_q3 <= swap_q2;
      zero_q3 <= zero_q2;
    end
  end

  // Symmetry and direction
  fp32_t first_cos;
  fp32_t first_sin;
  fp32_t cosine;
  fp32_t sine;

  assign first_cos = swap_q3 ? sin_q3 : cos_q3;
  assign first_sin = swap_q3 ? cos_q3 : sin_q3;

  // The table holds +0 at multiples of pi/2, so a zero is never negated
  always_comb begin
    case (quadrant_q3)
      2'd1: begin
        cosine = zero_q3 ? first_sin : negate(first_sin);
        sine   = first_cos;
      end
      2'd2: begin
        cosine = negate(first_cos);
        sine   = zero_q3 ? first_sin : negate(first_sin);
      end
      default: begin
        cosine = first_cos;
        sine   = first_sin;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) begin
      w.re <= cosine;
      w.im <= inverse ? sine : negate(sine);
    end
  end

endmodule
