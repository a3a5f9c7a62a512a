// Unsigned multiplier of the phase path with a latency of three cycles. The
// first stage forms 16x16 tile products and reduces them with a carry-save
// tree to a sum and a carry word. The carry-propagate add is split at the
// middle of the product over the next two stages, so no stage adds more than
// 64 bits. PROD_W below A_W + B_W keeps the product modulo 2^PROD_W.
module lip_phgen_mul #(
    parameter int A_W = 64,
    parameter int B_W = 64,
    parameter int PROD_W = A_W + B_W
) (
    input  logic              clk,
    input  logic [   A_W-1:0] a,
    input  logic [   B_W-1:0] b,
    output logic [PROD_W-1:0] prod
);

  localparam int SLICE_W = 16;
  localparam int A_SLICES = (A_W + SLICE_W - 1) / SLICE_W;
  localparam int B_SLICES = (B_W + SLICE_W - 1) / SLICE_W;
  localparam int ROWS = (A_SLICES > 1) ? 2 * B_SLICES : B_SLICES;
  localparam int LOW_W = (PROD_W + 1) / 2;
  localparam int HIGH_W = PROD_W - LOW_W;
  localparam int WIDE_W = (A_SLICES + B_SLICES) * SLICE_W;

  // 16x16 tiles, laid out as rows
  logic [A_SLICES*SLICE_W-1:0] a_wide;
  logic [B_SLICES*SLICE_W-1:0] b_wide;
  logic [WIDE_W-1:0] tile_rows[ROWS];
  logic [PROD_W-1:0] partial[ROWS];

  assign a_wide = (A_SLICES * SLICE_W)'(a);
  assign b_wide = (B_SLICES * SLICE_W)'(b);

  // Even slices of a fill one row per slice of b and odd slices a second,
  // so the tiles of a row never overlap and need no adder.
  always_comb begin
    for (int row = 0; row < ROWS; row++) tile_rows[row] = '0;
    for (int b_slice = 0; b_slice < B_SLICES; b_slice++) begin
      for (int a_slice = 0; a_slice < A_SLICES; a_slice++) begin
        tile_rows[(ROWS/B_SLICES)*b_slice+a_slice%2][(a_slice+b_slice)*SLICE_W+:2*SLICE_W] =
            a_wide[a_slice*SLICE_W+:SLICE_W] * b_wide[b_slice*SLICE_W+:SLICE_W];
      end
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    assign partial[row] = tile_rows[row][PROD_W-1:0];
  end

  // Carry-save tree
  logic [PROD_W-1:0] sum;
  logic [PROD_W-1:0] carry;
  logic [PROD_W-1:0] sum_q;
  logic [PROD_W-1:0] carry_q;

  lip_phgen_compress #(
      .ROWS(ROWS),
      .W   (PROD_W)
  ) u_compress (
      .rows (partial),
      .sum  (sum),
      .carry(carry)
  );

  always_ff @(posedge clk) begin
    sum_q   <= sum;
    carry_q <= carry;
  end

  // Low half
  logic [LOW_W:0] low;
  logic [LOW_W-1:0] low_q;
  logic low_carry_q;
  logic [HIGH_W-1:0] sum_high_q;
  logic [HIGH_W-1:0] carry_high_q;

  assign low = (LOW_W + 1)'(sum_q[LOW_W-1:0]) + (LOW_W + 1)'(carry_q[LOW_W-1:0]);

  always_ff @(posedge clk) begin
    low_q <= low[LOW_W-1:0];
    low_carry_q <= low[LOW_W];
    sum_high_q <= sum_q[PROD_W-1:LOW_W];
    carry_high_q <= carry_q[PROD_W-1:LOW_W];
  end

  // High half
  always_ff @(posedge clk) begin
    prod <= {sum_high_q + carry_high_q + HIGH_W'(low_carry_q), low_q};
  end

endmodule
