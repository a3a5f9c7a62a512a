// Range looks, scale and format of the power path, and the control that runs
// beside the two lanes of lip_out_power_lane. The valid and group fields of a
// sample pass through delay lines that match the lane pipelines, and meet the
// lane sums at the azimuth stage. The range looks are summed across lines
// through a RAM of partial sums indexed by the azimuth group.
module lip_out_power_range
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    localparam int LOOKS_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [3:0] looks_az,
    input logic [2:0] split,
    input fp32_t scale,
    input logic u16,

    input logic in_valid,
    input logic [2:0] in_position,
    input logic in_hold,
    input logic in_launch,
    input logic in_merge,
    input logic [LOG2_N-1:0] in_group,
    input logic in_run_end,
    input logic in_parity,
    input logic [1:0] in_first,
    input logic [1:0] in_emit,
    input logic in_carry,

    // Lane control at the power stage
    output logic power_valid,
    output logic [2:0] power_position,
    output logic power_hold,
    output logic power_launch,
    output logic [LOOKS_MAX-1:0] gather_pad,
    output logic [LOOKS_MAX-1:0] gather_held,

    input logic [1:0][FP_W-1:0] azimuth_sum,

    output logic [1:0] out_valid,
    output logic [1:0][FP_W-1:0] out_value,
    output logic [LOG2_N-1:0] out_group,
    output logic out_run_end,
    output logic out_parity,
    output logic out_sat,
    output logic busy
);

  localparam int CHAIN = LOOKS_MAX - 1;
  localparam int POWER_LAT = FP_MUL_LAT + FP_ADD_LAT;
  localparam int CHAIN_LAT = CHAIN * FP_ADD_LAT;
  localparam int CONVERT_LAT = 2;
  localparam int RANGE_LAT = RAM_RD_LAT + 2 * FP_ADD_LAT;
  localparam int OUT_LAT = 1 + FP_MUL_LAT + CONVERT_LAT;
  localparam int LATENCY = POWER_LAT + 1 + CHAIN_LAT + RANGE_LAT + OUT_LAT;
  localparam int TIMER_W = $clog2(LATENCY + 1);

  typedef struct packed {
    logic [LOG2_N-1:0] group;
    logic run_end;
    logic parity;
    logic [1:0] first;
    logic [1:0] emit;
    logic carry;
  } group_ctl_t;

  typedef struct packed {
    logic [2:0] position;
    logic hold;
    logic launch;
    logic merge;
    group_ctl_t group;
  } sample_ctl_t;

  // Power stage
  sample_ctl_t power_ctl;

  lip_out_valid_delay #(
      .WIDTH (1),
      .LENGTH(POWER_LAT)
  ) u_power_valid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in(in_valid),
      .out(power_valid)
  );

  lip_delay #(
      .WIDTH ($bits(sample_ctl_t)),
      .LENGTH(POWER_LAT)
  ) u_power_ctl (
      .clk(clk),
      .in({
        in_position,
        in_hold,
        in_launch,
        in_merge,
        in_group,
        in_run_end,
        in_parity,
        in_first,
        in_emit,
        in_carry
      }),
      .out(power_ctl)
  );

  assign power_position = power_ctl.position;
  assign power_hold = power_ctl.hold;
  assign power_launch = power_ctl.launch;

  always_comb begin
    for (int i = 0; i < LOOKS_MAX; i++) begin
      gather_pad[i]  = 4'(i) >= looks_az;
      gather_held[i] = power_ctl.merge && 3'(i) >= split;
    end
  end

  // Launch into the azimuth chains
  logic launch_valid;
  group_ctl_t launch_ctl;
  logic azimuth_valid;
  group_ctl_t azimuth_ctl;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) launch_valid <= 1'b0;
    else launch_valid <= power_valid && power_ctl.launch;
  end

  always_ff @(posedge clk) begin
    if (power_valid && power_ctl.launch) launch_ctl <= power_ctl.group;
  end

  lip_out_valid_delay #(
      .WIDTH (1),
      .LENGTH(CHAIN_LAT)
  ) u_chain_valid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in(launch_valid),
      .out(azimuth_valid)
  );

  lip_delay #(
      .WIDTH ($bits(group_ctl_t)),
      .LENGTH(CHAIN_LAT)
  ) u_chain_ctl (
      .clk(clk),
      .in (launch_ctl),
      .out(azimuth_ctl)
  );

  // Range looks. The partial sum of a group that goes on into the next line
  // waits in the accumulator at the azimuth group's address. The same
  // address comes back a whole line later, long after its write.
  logic [FP_W-1:0] partial;
  logic [1:0][FP_W-1:0] range_in;
  logic range_valid;
  group_ctl_t range_ctl;
  logic [FP_W-1:0] lane0_sum;
  logic [FP_W-1:0] lane1_sum;
  logic [FP_W-1:0] lane0_held;
  logic [FP_W-1:0] lane1_in;
  logic [FP_W-1:0] lane1_base;
  logic sum_valid;
  group_ctl_t middle_ctl;
  logic [LOG2_N-1:0] sum_group;
  logic sum_run_end;
  logic sum_parity;
  logic [1:0] sum_emit;
  logic sum_carry;

  lip_ram_1r1w #(
      .WIDTH(FP_W),
      .DEPTH(1 << LOG2_N)
  ) u_accumulator (
      .clk(clk),
      .we(sum_valid && sum_carry),
      .waddr(sum_group),
      .wdata(lane1_sum),
      .re(azimuth_valid && !azimuth_ctl.first[0]),
      .raddr(azimuth_ctl.group),
      .rdata(partial)
  );

  lip_delay #(
      .WIDTH (2 * FP_W),
      .LENGTH(RAM_RD_LAT)
  ) u_range_data (
      .clk(clk),
      .in (azimuth_sum),
      .out(range_in)
  );

  lip_out_valid_delay #(
      .WIDTH (1),
      .LENGTH(RAM_RD_LAT)
  ) u_range_valid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in(azimuth_valid),
      .out(range_valid)
  );

  lip_delay #(
      .WIDTH ($bits(group_ctl_t)),
      .LENGTH(RAM_RD_LAT)
  ) u_range_ctl (
      .clk(clk),
      .in (azimuth_ctl),
      .out(range_ctl)
  );

  // A cell that starts its range group adds to +0, which returns the cell's
  // own sum and ignores whatever the accumulator held
  lip_fp_add u_lane0_add (
      .clk(clk),
      .en (1'b1),
      .a  (range_ctl.first[0] ? FP_ZERO : partial),
      .b  (range_in[0]),
      .sum(lane0_sum)
  );

  lip_delay #(
      .WIDTH (FP_W),
      .LENGTH(FP_ADD_LAT)
  ) u_lane1_wait (
      .clk(clk),
      .in (range_in[1]),
      .out(lane1_in)
  );

  lip_delay #(
      .WIDTH ($bits(group_ctl_t)),
      .LENGTH(FP_ADD_LAT)
  ) u_middle_ctl (
      .clk(clk),
      .in (range_ctl),
      .out(middle_ctl)
  );

  assign lane1_base = middle_ctl.first[1] ? FP_ZERO : lane0_sum;

  lip_fp_add u_lane1_add (
      .clk(clk),
      .en (1'b1),
      .a  (lane1_base),
      .b  (lane1_in),
      .sum(lane1_sum)
  );

  lip_delay #(
      .WIDTH (FP_W),
      .LENGTH(FP_ADD_LAT)
  ) u_lane0_wait (
      .clk(clk),
      .in (lane0_sum),
      .out(lane0_held)
  );

  lip_out_valid_delay #(
      .WIDTH (1),
      .LENGTH(2 * FP_ADD_LAT)
  ) u_sum_valid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in(range_valid),
      .out(sum_valid)
  );

  lip_delay #(
      .WIDTH (LOG2_N + 5),
      .LENGTH(FP_ADD_LAT)
  ) u_sum_ctl (
      .clk(clk),
      .in({
        middle_ctl.group, middle_ctl.run_end, middle_ctl.parity, middle_ctl.emit, middle_ctl.carry
      }),
      .out({sum_group, sum_run_end, sum_parity, sum_emit, sum_carry})
  );

  // Scale and format
  logic [1:0][FP_W-1:0] scaled;
  logic [1:0][FP_W-1:0] scaled_held;
  logic [1:0][15:0] converted;
  logic [1:0] saturated;
  logic [1:0] pixel_valid;
  logic [1:0] emit_valid;

  // The sums are registered once more before the scale multiply, because a
  // multiplier input fans out to the whole partial-product array
  logic [1:0][FP_W-1:0] scale_in;

  always_ff @(posedge clk) begin
    scale_in <= {lane1_sum, lane0_held};
  end

  lip_fp_mul u_scale0 (
      .clk (clk),
      .en  (1'b1),
      .a   (scale_in[0]),
      .b   (scale),
      .prod(scaled[0])
  );

  lip_fp_mul u_scale1 (
      .clk (clk),
      .en  (1'b1),
      .a   (scale_in[1]),
      .b   (scale),
      .prod(scaled[1])
  );

  for (genvar lane = 0; lane < 2; lane++) begin : g_format
    lip_out_u16 u_u16 (
        .clk(clk),
        .value(scaled[lane]),
        .result(converted[lane]),
        .saturated(saturated[lane])
    );
  end

  lip_delay #(
      .WIDTH (2 * FP_W),
      .LENGTH(CONVERT_LAT)
  ) u_fp32_wait (
      .clk(clk),
      .in (scaled),
      .out(scaled_held)
  );

  assign emit_valid = {2{sum_valid}} & sum_emit;

  lip_out_valid_delay #(
      .WIDTH (2),
      .LENGTH(OUT_LAT)
  ) u_pixel_valid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in(emit_valid),
      .out(pixel_valid)
  );

  lip_delay #(
      .WIDTH (LOG2_N + 2),
      .LENGTH(OUT_LAT)
  ) u_pixel_ctl (
      .clk(clk),
      .in ({sum_group, sum_run_end, sum_parity}),
      .out({out_group, out_run_end, out_parity})
  );

  assign out_valid = pixel_valid;

  for (genvar lane = 0; lane < 2; lane++) begin : g_out
    assign out_value[lane] = u16 ? {16'h0000, converted[lane]} : scaled_held[lane];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_sat <= 1'b0;
    else out_sat <= u16 && |(pixel_valid & saturated);
  end

  // Busy until the last sample in has left
  logic [TIMER_W-1:0] timer;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) timer <= '0;
    else if (in_valid) timer <= TIMER_W'(LATENCY);
    else if (timer != '0) timer <= timer - TIMER_W'(1);
  end

  assign busy = timer != '0;

endmodule
