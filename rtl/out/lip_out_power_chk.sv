`ifndef SYNTHESIS
// Invariants of the power path of lip_out
module lip_out_power_chk
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [3:0] looks_az,
    input logic [2:0] split,
    input logic u16,
    input logic power_valid,
    input logic [2:0] position,
    input logic launch,
    input logic merge,
    input logic hold,
    input logic in_launch,
    input logic [LOG2_N-1:0] in_group,
    input logic launch_valid,
    input logic launch_carry,
    input logic [LOG2_N-1:0] launch_group,
    input logic ram_we,
    input logic ram_re,
    input logic [LOG2_N-1:0] ram_waddr,
    input logic [LOG2_N-1:0] ram_raddr,
    input logic out_sat,
    input logic busy,
    input logic in_valid
);

  // Accumulator writes in flight. A launch that carries reads its word at
  // the azimuth stage and writes it DELAY cycles later, and a flush drops
  // every launch in between.
  localparam int DELAY = RAM_RD_LAT + 2 * FP_ADD_LAT;

  logic [DELAY-1:0] flight_valid;
  logic [DELAY-1:0][LOG2_N-1:0] flight_group;
  logic in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) flight_valid <= '0;
    else flight_valid <= {flight_valid[DELAY-2:0], launch_valid && launch_carry};
    flight_group <= {flight_group[DELAY-2:0], launch_group};
  end

  always_comb begin
    in_flight = 1'b0;
    for (int i = 0; i < DELAY; i++) begin
      if (flight_valid[i] && flight_group[i] == ram_raddr) in_flight = 1'b1;
    end
  end

  // A group enters the power path again only after the write of its
  // previous launch has landed, which is what keeps the reads below clear of
  // the writes
  logic [DELAY-1:0] recent_valid;
  logic [DELAY-1:0][LOG2_N-1:0] recent_group;
  logic repeated;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) recent_valid <= '0;
    else recent_valid <= {recent_valid[DELAY-2:0], in_valid && in_launch};
    recent_group <= {recent_group[DELAY-2:0], in_group};
  end

  always_comb begin
    repeated = 1'b0;
    for (int i = 0; i < DELAY; i++) begin
      if (recent_valid[i] && recent_group[i] == in_group) repeated = 1'b1;
    end
  end

  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_launch && !flush |-> !repeated);

  // A group word is never read in the cycle it is written
  a_accumulator_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we && ram_re |-> ram_waddr != ram_raddr);

  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we == flight_valid[DELAY-1] && (!ram_we || ram_waddr == flight_group[DELAY-1]));

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> !in_flight);

  a_position_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid |-> 4'(position) < looks_az);

  a_launch_at_group_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      power_valid && launch |->
      (merge ? position == split - 3'd1 : 4'(position) == looks_az - 4'd1) && !hold);

  a_merge_needs_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      power_valid && (merge || hold) |-> split != '0);

  a_sat_only_uint16 :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat |-> $past(u16));

  a_busy_with_input :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> busy);

endmodule

bind lip_out_power_range lip_out_power_chk #(
    .LOG2_N(LOG2_N)
) u_power_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .looks_az(looks_az),
    .split(split),
    .u16(u16),
    .power_valid(power_valid),
    .position(power_ctl.position),
    .launch(power_ctl.launch),
    .merge(power_ctl.merge),
    .hold(power_ctl.hold),
    .in_launch(in_launch),
    .in_group(in_group),
    .launch_valid(azimuth_valid),
    .launch_carry(azimuth_ctl.carry),
    .launch_group(azimuth_ctl.group),
    .ram_we(sum_valid && sum_carry),
    .ram_re(azimuth_valid && !azimuth_ctl.first[0]),
    .ram_waddr(sum_group),
    .ram_raddr(azimuth_ctl.group),
    .out_sat(out_sat),
    .busy(busy),
    .in_valid(in_valid)
);
`endif
