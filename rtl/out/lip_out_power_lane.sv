// One lane of the power path with its azimuth looks. The lane forms |x|^2,
// keeps the powers of an azimuth group at their positions and sums a launched
// group in a fixed chain of seven adders. Its control comes from
// lip_out_power_range at the power stage, FP_MUL_LAT + FP_ADD_LAT cycles after
// the sample, and the sum leaves 1 + 7 * FP_ADD_LAT cycles after the launch.
module lip_out_power_lane
  import lip_pkg::*;
#(
    localparam int LOOKS_MAX = 8
) (
    input logic clk,

    input cplx_t in_data,

    input logic power_valid,
    input logic [2:0] power_position,
    input logic power_hold,
    input logic power_launch,
    input logic [LOOKS_MAX-1:0] gather_pad,
    input logic [LOOKS_MAX-1:0] gather_held,

    output logic [FP_W-1:0] sum
);

  localparam int CHAIN = LOOKS_MAX - 1;

  typedef logic [LOOKS_MAX-1:0][FP_W-1:0] looks_t;

  // Power of each sample
  logic [FP_W-1:0] square_re;
  logic [FP_W-1:0] square_im;
  logic [FP_W-1:0] power;

  lip_fp_mul u_square_re (
      .clk (clk),
      .en  (1'b1),
      .a   (in_data.re),
      .b   (in_data.re),
      .prod(square_re)
  );

  lip_fp_mul u_square_im (
      .clk (clk),
      .en  (1'b1),
      .a   (in_data.im),
      .b   (in_data.im),
      .prod(square_im)
  );

  lip_fp_add u_sum (
      .clk(clk),
      .en (1'b1),
      .a  (square_re),
      .b  (square_im),
      .sum(power)
  );

  // Group collection. The group that the start index splits has its upper
  // part at the start of the line and its lower part at the end, so the
  // upper part waits in a bank of its own.
  looks_t collect;
  looks_t held;
  looks_t gathered;
  looks_t launch_sums;

  always_ff @(posedge clk) begin
    if (power_valid) begin
      if (power_hold) held[power_position] <= power;
      else collect[power_position] <= power;
    end
  end

  // Positions past L_a (gather_pad) add +0, which leaves every value of this
  // path unchanged: a power is never -0 and a NaN is already the quiet NaN.
  always_comb begin
    for (int i = 0; i < LOOKS_MAX; i++) begin
      if (gather_pad[i]) gathered[i] = FP_ZERO;
      else if (3'(i) == power_position) gathered[i] = power;
      else if (gather_held[i]) gathered[i] = held[i];
      else gathered[i] = collect[i];
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid && power_launch) launch_sums <= gathered;
  end

  // Azimuth looks, added in increasing azimuth index
  logic [CHAIN:0][FP_W-1:0] chain_sum;

  assign chain_sum[0] = launch_sums[0];

  for (genvar step = 1; step <= CHAIN; step++) begin : g_chain
    logic [FP_W-1:0] addend;

    if (step == 1) begin : g_now
      assign addend = launch_sums[1];
    end else begin : g_wait
      lip_delay #(
          .WIDTH (FP_W),
          .LENGTH((step - 1) * FP_ADD_LAT)
      ) u_wait (
          .clk(clk),
          .in (launch_sums[step]),
          .out(addend)
      );
    end

    lip_fp_add u_add (
        .clk(clk),
        .en (1'b1),
        .a  (chain_sum[step-1]),
        .b  (addend),
        .sum(chain_sum[step])
    );
  end

  assign sum = chain_sum[CHAIN];

endmodule
