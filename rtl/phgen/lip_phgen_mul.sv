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

  function automatic int rows_after(int levels);
    int rows = ROWS;
    for (int level = 0; level < levels; level++) rows = rows / 3 * 2 + rows % 3;
    return rows;
  endfunction

  function automatic int level_count();
    int levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int LEVELS = level_count();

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

  // 3:2 tree
  logic [PROD_W-1:0] sum_q;
  logic [PROD_W-1:0] carry_q;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_ROWS = rows_after(level);
    localparam int GROUPS = IN_ROWS / 3;
    localparam int OUT_ROWS = rows_after(level + 1);

    logic [PROD_W-1:0] in_rows [ IN_ROWS];
    logic [PROD_W-1:0] out_rows[OUT_ROWS];

    if (level == 0) begin : g_first
      assign in_rows = partial;
    end else begin : g_next
      assign in_rows = g_level[level-1].out_rows;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [PROD_W-1:0] x;
      logic [PROD_W-1:0] y;
      logic [PROD_W-1:0] z;

      assign x = in_rows[3*group];
      assign y = in_rows[3*group+1];
      assign z = in_rows[3*group+2];
      assign out_rows[2*group] = x ^ y ^ z;
      assign out_rows[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar row = 2 * GROUPS; row < OUT_ROWS; row++) begin : g_pass
      assign out_rows[row] = in_rows[row+GROUPS];
    end
  end

  if (LEVELS == 0) begin : g_no_tree
    always_ff @(posedge clk) begin
      sum_q   <= partial[0];
      carry_q <= (ROWS > 1) ? partial[ROWS-1] : '0;
    end
  end else begin : g_tree
    always_ff @(posedge clk) begin
      sum_q   <= g_level[LEVELS-1].out_rows[0];
      carry_q <= g_level[LEVELS-1].out_rows[1];
    end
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
