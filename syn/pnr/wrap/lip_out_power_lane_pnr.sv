// One lane of the lip_out power path, for the layout flow
module lip_out_power_lane_pnr
  import lip_pkg::*;
(
    input logic clk,

    // Samples
    input cplx_t in_data,

    // Collection at the power stage
    input logic power_valid,
    input logic [2:0] power_position,
    input logic power_hold,
    input logic power_launch,
    input logic [7:0] gather_pad,
    input logic [7:0] gather_held,

    // Azimuth sum
    output logic [FP_W-1:0] sum
);

  lip_out_power_lane u_lane (
      .clk(clk),
      .in_data(in_data),
      .power_valid(power_valid),
      .power_position(power_position),
      .power_hold(power_hold),
      .power_launch(power_launch),
      .gather_pad(gather_pad),
      .gather_held(gather_held),
      .sum(sum)
  );

endmodule
