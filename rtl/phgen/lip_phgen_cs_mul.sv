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

  // 3:2 tree
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_ROWS = rows_after(level);
    localparam int GROUPS = IN_ROWS / 3;
    localparam int OUT_ROWS = rows_after(level + 1);

    logic [W-1:0] in_rows [ IN_ROWS];
    logic [W-1:0] out_rows[OUT_ROWS];

    if (level == 0) begin : g_first
      assign in_rows = rows_q;
    end else begin : g_next
      assign in_rows = g_level[level-1].out_rows;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [W-1:0] x;
      logic [W-1:0] y;
      logic [W-1:0] z;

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

  logic [W-1:0] sum_q;
  logic [W-1:0] carry_q;

  always_ff @(posedge clk) begin
    sum_q   <= g_level[LEVELS-1].out_rows[0];
    carry_q <= g_level[LEVELS-1].out_rows[1];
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
