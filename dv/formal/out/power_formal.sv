// Formal harness for lip_out_power: range-look accumulator reads and writes
module power_formal
  import lip_pkg::*;
#(
    parameter int LOG2_N = 4,
    parameter int WINDOW = 10
) (
    input logic clk,

    // Free choices of the environment, new every cycle
    input logic any_flush,
    input logic [3:0] any_looks_az,
    input logic [2:0] any_split,
    input logic any_u16,
    input logic any_valid,
    input logic [2:0] any_position,
    input logic any_hold,
    input logic any_launch,
    input logic any_merge,
    input logic [LOG2_N-1:0] any_group,
    input logic any_run_end,
    input logic any_parity,
    input logic [1:0] any_first,
    input logic [1:0] any_emit,
    input logic any_carry
);

  // Reset in the first cycle only
  logic [1:0] age = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
  end

  assign rst_n = age != 2'd0;

  logic [1:0] out_valid;
  logic [1:0][FP_W-1:0] out_value;
  logic [LOG2_N-1:0] out_group;
  logic out_run_end;
  logic out_parity;
  logic out_sat;
  logic busy;

  lip_out_power #(
      .LOG2_N(LOG2_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(any_flush),
      .looks_az(any_looks_az),
      .split(any_split),
      .scale(32'h3f80_0000),
      .u16(any_u16),
      .in_valid(any_valid),
      .in_data('0),
      .in_position(any_position),
      .in_hold(any_hold),
      .in_launch(any_launch),
      .in_merge(any_merge),
      .in_group(any_group),
      .in_run_end(any_run_end),
      .in_parity(any_parity),
      .in_first(any_first),
      .in_emit(any_emit),
      .in_carry(any_carry),
      .out_valid(out_valid),
      .out_value(out_value),
      .out_group(out_group),
      .out_run_end(out_run_end),
      .out_parity(out_parity),
      .out_sat(out_sat),
      .busy(busy)
  );

  // Launch spacing. lip_out never launches a group into the power path
  // again within WINDOW cycles of its last launch. A flush drops every launch
  // still in the path, so the window starts again after one.
  logic [WINDOW-1:0] recent_valid;
  logic [WINDOW-1:0][LOG2_N-1:0] recent_group;
  logic repeated;

  always_ff @(posedge clk) begin
    if (!rst_n || any_flush) recent_valid <= '0;
    else recent_valid <= {recent_valid[WINDOW-2:0], any_valid && any_launch};
    recent_group <= {recent_group[WINDOW-2:0], any_group};
  end

  always_comb begin
    repeated = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (recent_valid[i] && recent_group[i] == any_group) repeated = 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !any_flush && any_valid && any_launch) assume (!repeated);
  end

endmodule

// Accumulator writes in flight. A launch that carries is announced at the
// azimuth stage, where it also reads, and writes its word DELAY cycles later.
// The watch keeps those launches in a line of its own, so the writes in
// flight depend only on the last DELAY cycles and induction can close.
module out_power_watch
  import lip_pkg::*;
#(
    parameter int LOG2_N = 4,
    parameter int DELAY  = RAM_RD_LAT + 2 * FP_ADD_LAT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic launch_valid,
    input logic launch_carry,
    input logic [LOG2_N-1:0] launch_group,
    input logic ram_we,
    input logic [LOG2_N-1:0] ram_waddr,
    input logic ram_re,
    input logic [LOG2_N-1:0] ram_raddr
);

  logic [DELAY-1:0] flight_valid;
  logic [DELAY-1:0][LOG2_N-1:0] flight_group;
  logic in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[DELAY-2:0], launch_valid && launch_carry};
    end
    flight_group <= {flight_group[DELAY-2:0], launch_group};
  end

  always_comb begin
    in_flight = 1'b0;
    for (int i = 0; i < DELAY; i++) begin
      if (flight_valid[i] && flight_group[i] == ram_raddr) in_flight = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Each write lands exactly DELAY cycles after its launch
      assert (ram_we == flight_valid[DELAY-1]);
      if (ram_we) assert (ram_waddr == flight_group[DELAY-1]);

      // No read of a word whose write is still on its way, or lands now
      if (ram_re) assert (!in_flight);

      cover (ram_re && ram_we);
      cover (ram_re && flight_valid != '0);
    end
  end

endmodule

bind lip_out_power_range out_power_watch #(
    .LOG2_N(LOG2_N)
) u_power_watch (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .launch_valid(azimuth_valid),
    .launch_carry(azimuth_ctl.carry),
    .launch_group(azimuth_ctl.group),
    .ram_we(sum_valid && sum_carry),
    .ram_waddr(sum_group),
    .ram_re(azimuth_valid && !azimuth_ctl.first[0]),
    .ram_raddr(azimuth_ctl.group)
);
