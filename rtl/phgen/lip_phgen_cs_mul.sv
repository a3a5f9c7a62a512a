// Wide multiplier of the chirp scaling geometry engine, modulo 2^W, with a
// latency of five cycles. Stage 1 registers the 16x16 tile products, stage 2
// reduces them with a carry-save tree, and stages 3 to 5 each add one third of
// the width with the carry of the stage before, so no stage adds more than
// W/3 bits. Sign-extended operands give the signed product modulo 2^W.
module lip_phgen_cs_mul #(
    parameter int W = 150
) (
    input  logic         clk,
    input  logic [W-1:0] a,
    input  logic [W-1:0] b,
    output logic [W-1:0] prod
);

  localparam int SLICE_W = 16;
  localparam int SLICES = (W + SLICE_W - 1) / SLICE_W;
  localparam int ROWS = 2 * SLICES;
  localparam int WIDE_W = 2 * SLICES * SLICE_W;
  localparam int CHUNK_W = (W + 2) / 3;
  localparam int TOP_W = W - 2 * CHUNK_W;

  // Tile products, two rows per slice of b so that the tiles of a row never
  // overlap. Tiles that start at or above bit W are not needed modulo 2^W.
  logic [SLICES*SLICE_W-1:0] a_wide;
  logic [SLICES*SLICE_W-1:0] b_wide;
  logic [WIDE_W-1:0] tile_rows[ROWS];
  logic [W-1:0] rows_q[ROWS];

  assign a_wide = (SLICES * SLICE_W)'(a);
  assign b_wide = (SLICES * SLICE_W)'(b);

  always_comb begin
    for (int row = 0; row < ROWS; row++) tile_rows[row] = '0;
    for (int b_slice = 0; b_slice < SLICES; b_slice++) begin
      for (int a_slice = 0; a_slice + b_slice < SLICES; a_slice++) begin
        tile_rows[2*b_slice+a_slice%2][(a_slice+b_slice)*SLICE_W+:2*SLICE_W] =
            a_wide[a_slice*SLICE_W+:SLICE_W] * b_wide[b_slice*SLICE_W+:SLICE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) rows_q[row] <= tile_rows[row][W-1:0];
  end

  // Carry-save tree
  logic [W-1:0] sum;
  logic [W-1:0] carry;
  logic [W-1:0] sum_q;
  logic [W-1:0] carry_q;

  lip_phgen_compress #(
      .ROWS(ROWS),
      .W   (W)
  ) u_compress (
      .rows (rows_q),
      .sum  (sum),
      .carry(carry)
  );

  always_ff @(posedge clk) begin
    sum_q   <= sum;
    carry_q <= carry;
  end

  // Carry-propagate add, one third per stage
  logic [CHUNK_W:0] low;
  logic [CHUNK_W-1:0] low_q;
  logic low_carry_q;
  logic [W-CHUNK_W-1:0] upper_sum_q;
  logic [W-CHUNK_W-1:0] upper_carry_q;

  assign low = (CHUNK_W + 1)'(sum_q[CHUNK_W-1:0]) + (CHUNK_W + 1)'(carry_q[CHUNK_W-1:0]);

  always_ff @(posedge clk) begin
    low_q <= low[CHUNK_W-1:0];
    low_carry_q <= low[CHUNK_W];
    upper_sum_q <= sum_q[W-1:CHUNK_W];
    upper_carry_q <= carry_q[W-1:CHUNK_W];
  end

  logic [CHUNK_W:0] middle;
  logic [2*CHUNK_W-1:0] lower_q;
  logic middle_carry_q;
  logic [TOP_W-1:0] top_sum_q;
  logic [TOP_W-1:0] top_carry_q;

  assign middle = (CHUNK_W + 1)'(upper_sum_q[CHUNK_W-1:0]) +
      (CHUNK_W + 1)'(upper_carry_q[CHUNK_W-1:0]) + (CHUNK_W + 1)'(low_carry_q);

  always_ff @(posedge clk) begin
    lower_q <= {middle[CHUNK_W-1:0], low_q};
    middle_carry_q <= middle[CHUNK_W];
    top_sum_q <= upper_sum_q[W-CHUNK_W-1:CHUNK_W];
    top_carry_q <= upper_carry_q[W-CHUNK_W-1:CHUNK_W];
  end

  always_ff @(posedge clk) begin
    prod <= {top_sum_q + top_carry_q + TOP_W'(middle_carry_q), lower_q};
  end

endmodule
