// First stage of the CS wide multiplier: the 16x16 tile products of B_SLICES
// slices of b from B_FIRST on, registered as rows
module lip_phgen_cs_tiles #(
    parameter  int W        = 150,
    parameter  int B_FIRST  = 0,
    parameter  int B_SLICES = 10,
    localparam int ROWS     = 2 * B_SLICES
) (
    input  logic         clk,
    input  logic [W-1:0] a,
    input  logic [W-1:0] b,
    output logic [W-1:0] rows[ROWS]
);

  localparam int SLICE_W = 16;
  localparam int SLICES = (W + SLICE_W - 1) / SLICE_W;
  localparam int WIDE_W = 2 * SLICES * SLICE_W;

  // Two rows per slice of b so that the tiles of a row never overlap. Tiles
  // that start at or above bit W are not needed modulo 2^W.
  logic [SLICES*SLICE_W-1:0] a_wide;
  logic [SLICES*SLICE_W-1:0] b_wide;
  logic [WIDE_W-1:0] tile_rows[ROWS];

  assign a_wide = (SLICES * SLICE_W)'(a);
  assign b_wide = (SLICES * SLICE_W)'(b);

  always_comb begin
    for (int row = 0; row < ROWS; row++) tile_rows[row] = '0;
    for (int b_slice = B_FIRST; b_slice < B_FIRST + B_SLICES; b_slice++) begin
      for (int a_slice = 0; a_slice + b_slice < SLICES; a_slice++) begin
        tile_rows[2*(b_slice-B_FIRST)+a_slice%2][(a_slice+b_slice)*SLICE_W+:2*SLICE_W] =
            a_wide[a_slice*SLICE_W+:SLICE_W] * b_wide[b_slice*SLICE_W+:SLICE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) rows[row] <= tile_rows[row][W-1:0];
  end

endmodule
