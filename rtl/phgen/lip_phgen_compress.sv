// Carry-save reduction of partial-product rows to a sum and a carry row,
// with 3:2 compressors level by level
module lip_phgen_compress #(
    parameter int ROWS = 4,
    parameter int W = 64
) (
    input  logic [W-1:0] rows [ROWS],
    output logic [W-1:0] sum,
    output logic [W-1:0] carry
);

  function automatic int rows_after(int levels);
    int count = ROWS;
    for (int level = 0; level < levels; level++) count = count / 3 * 2 + count % 3;
    return count;
  endfunction

  function automatic int level_count();
    int levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int LEVELS = level_count();

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_ROWS = rows_after(level);
    localparam int GROUPS = IN_ROWS / 3;
    localparam int OUT_ROWS = rows_after(level + 1);

    logic [W-1:0] in_rows [ IN_ROWS];
    logic [W-1:0] out_rows[OUT_ROWS];

    if (level == 0) begin : g_first
      assign in_rows = rows;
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

  if (LEVELS == 0) begin : g_no_tree
    assign sum   = rows[0];
    assign carry = (ROWS > 1) ? rows[ROWS-1] : '0;
  end else begin : g_tree
    assign sum   = g_level[LEVELS-1].out_rows[0];
    assign carry = g_level[LEVELS-1].out_rows[1];
  end

endmodule
