// Control, range looks and format of the lip_out power path, for the layout flow
module lip_out_power_range_pnr
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Format
    input logic [3:0] looks_az,
    input logic [2:0] split,
    input fp32_t scale,
    input logic u16,

    // Sample control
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

    // Lane control
    output logic power_valid,
    output logic [2:0] power_position,
    output logic power_hold,
    output logic power_launch,
    output logic [7:0] gather_pad,
    output logic [7:0] gather_held,

    // Lane sums
    input logic [1:0][FP_W-1:0] azimuth_sum,

    // Powers
    output logic [1:0] out_valid,
    output logic [1:0][FP_W-1:0] out_value,
    output logic [LOG2_N-1:0] out_group,
    output logic out_run_end,
    output logic out_parity,
    output logic out_sat,
    output logic busy
);

  lip_out_power_range #(
      .LOG2_N(LOG2_N)
  ) u_range (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .looks_az(looks_az),
      .split(split),
      .scale(scale),
      .u16(u16),
      .in_valid(in_valid),
      .in_position(in_position),
      .in_hold(in_hold),
      .in_launch(in_launch),
      .in_merge(in_merge),
      .in_group(in_group),
      .in_run_end(in_run_end),
      .in_parity(in_parity),
      .in_first(in_first),
      .in_emit(in_emit),
      .in_carry(in_carry),
      .power_valid(power_valid),
      .power_position(power_position),
      .power_hold(power_hold),
      .power_launch(power_launch),
      .gather_pad(gather_pad),
      .gather_held(gather_held),
      .azimuth_sum(azimuth_sum),
      .out_valid(out_valid),
      .out_value(out_value),
      .out_group(out_group),
      .out_run_end(out_run_end),
      .out_parity(out_parity),
      .out_sat(out_sat),
      .busy(busy)
  );

endmodule
