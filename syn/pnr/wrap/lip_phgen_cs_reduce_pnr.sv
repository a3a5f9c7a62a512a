// Carry-save tree and final add of the CS wide multiplier with packed ports,
// for the layout flow
module lip_phgen_cs_reduce_pnr (
    input  logic                clk,
    input  logic [19:0][149:0] rows,
    output logic        [149:0] prod
);

  logic [149:0] tile_rows[20];

  for (genvar row = 0; row < 20; row++) begin : g_row
    assign tile_rows[row] = rows[row];
  end

  lip_phgen_cs_reduce #(
      .ROWS(20),
      .W   (150)
  ) u_reduce (
      .clk (clk),
      .rows(tile_rows),
      .prod(prod)
  );

endmodule
