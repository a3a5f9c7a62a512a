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

  // Slice s of b has SLICES - s tiles. The low group takes as many slices as
  // stay within half of the tiles (slices 0 to 2 of 10, 27 of 55 tiles), so
  // that the two groups can be laid out as parts of about the same size.
  function automatic int low_slice_count();
    int tiles = 0;
    int slices = 0;
    while (2 * (tiles + SLICES - slices) <= SLICES * (SLICES + 1) / 2) begin
      tiles += SLICES - slices;
      slices++;
    end
    return slices;
  endfunction

  localparam int LOW_SLICES = low_slice_count();
  localparam int HIGH_SLICES = SLICES - LOW_SLICES;

  // Tile products in two groups of slices of b
  logic [W-1:0] low_rows[2*LOW_SLICES];
  logic [W-1:0] high_rows[2*HIGH_SLICES];
  logic [W-1:0] rows_q[ROWS];

  lip_phgen_cs_tiles #(
      .W       (W),
      .B_FIRST (0),
      .B_SLICES(LOW_SLICES)
  ) u_tiles_low (
      .clk (clk),
      .a   (a),
      .b   (b),
      .rows(low_rows)
  );

  lip_phgen_cs_tiles #(
      .W       (W),
      .B_FIRST (LOW_SLICES),
      .B_SLICES(HIGH_SLICES)
  ) u_tiles_high (
      .clk (clk),
      .a   (a),
      .b   (b),
      .rows(high_rows)
  );

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    if (row < 2 * LOW_SLICES) begin : g_low
      assign rows_q[row] = low_rows[row];
    end else begin : g_high
      assign rows_q[row] = high_rows[row-2*LOW_SLICES];
    end
  end

  // Carry-save tree and carry-propagate add
  lip_phgen_cs_reduce #(
      .ROWS(ROWS),
      .W   (W)
  ) u_reduce (
      .clk (clk),
      .rows(rows_q),
      .prod(prod)
  );

endmodule
