// Tile products of the CS wide multiplier for B_SLICES slices of b, with
// packed ports, for the layout flow
module lip_phgen_cs_tiles_pnr #(
    parameter int B_FIRST  = 0,
    parameter int B_SLICES = 3
) (
    input  logic                          clk,
    input  logic                  [149:0] a,
    input  logic                  [149:0] b,
    output logic [2*B_SLICES-1:0][149:0] rows
);

  logic [149:0] tile_rows[2*B_SLICES];

  for (genvar row = 0; row < 2 * B_SLICES; row++) begin : g_row
    assign rows[row] = tile_rows[row];
  end

  lip_phgen_cs_tiles #(
      .W       (150),
      .B_FIRST (B_FIRST),
      .B_SLICES(B_SLICES)
  ) u_tiles (
      .clk (clk),
      .a   (a),
      .b   (b),
      .rows(tile_rows)
  );

endmodule
