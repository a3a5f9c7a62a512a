// Unsigned multiplier for the phase path, three stages: 16-bit slices of b
// times a, sums of slice pairs, and the final sum
module lip_phgen_mul #(
    parameter int A_W = 64,
    parameter int B_W = 64
) (
    input  logic               clk,
    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    output logic [A_W+B_W-1:0] prod
);

  localparam int SLICE_W = 16;
  localparam int SLICES = (B_W + SLICE_W - 1) / SLICE_W;
  localparam int PAIRS = (SLICES + 1) / 2;
  localparam int PROD_W = A_W + B_W;
  localparam int PART_W = A_W + SLICE_W;

  logic [SLICES*SLICE_W-1:0] b_wide;
  logic [PART_W-1:0] part_q[SLICES];
  logic [PROD_W-1:0] pair_q[PAIRS];
  logic [PROD_W-1:0] total;

  assign b_wide = (SLICES * SLICE_W)'(b);

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      part_q[slice] <= PART_W'(a) * PART_W'(b_wide[slice*SLICE_W+:SLICE_W]);
    end
  end

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (2 * pair + 1 < SLICES) begin
        pair_q[pair] <= (PROD_W'(part_q[2*pair]) << (2 * pair * SLICE_W)) +
            (PROD_W'(part_q[2*pair+1]) << ((2 * pair + 1) * SLICE_W));
      end else begin
        pair_q[pair] <= PROD_W'(part_q[2*pair]) << (2 * pair * SLICE_W);
      end
    end
  end

  always_comb begin
    total = '0;
    for (int pair = 0; pair < PAIRS; pair++) total = total + pair_q[pair];
  end

  always_ff @(posedge clk) prod <= total;

endmodule
