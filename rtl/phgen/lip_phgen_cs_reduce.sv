// Stages 2 to 5 of the CS wide multiplier. Stage 2 reduces the tile rows with
// a carry-save tree, and stages 3 to 5 each add one third of the width with
// the carry of the stage before.
module lip_phgen_cs_reduce #(
    parameter int ROWS = 20,
    parameter int W = 150
) (
    input  logic         clk,
    input  logic [W-1:0] rows[ROWS],
    output logic [W-1:0] prod
);

  localparam int CHUNK_W = (W + 2) / 3;
  localparam int TOP_W = W - 2 * CHUNK_W;

  // Carry-save tree
  logic [W-1:0] sum;
  logic [W-1:0] carry;
  logic [W-1:0] sum_q;
  logic [W-1:0] carry_q;

  lip_phgen_compress #(
      .ROWS(ROWS),
      .W   (W)
  ) u_compress (
      .rows (rows),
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
