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
  logic repeated;

  lip_out_power_line_chk #(
      .LOG2_N(LOG2_N),
      .DEPTH (WINDOW)
  ) u_recent (
      .clk(clk),
      .rst_n(rst_n),
      .flush(any_flush),
      .push(any_valid && any_launch),
      .push_group(any_group),
      .probe_group(any_group),
      .hit(repeated),
      .occupied(),
      .oldest_valid(),
      .oldest_group()
  );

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

  logic in_flight;
  logic flight_busy;
  logic land_valid;
  logic [LOG2_N-1:0] land_group;

  lip_out_power_line_chk #(
      .LOG2_N(LOG2_N),
      .DEPTH (DELAY)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(launch_valid && launch_carry),
      .push_group(launch_group),
      .probe_group(ram_raddr),
      .hit(in_flight),
      .occupied(flight_busy),
      .oldest_valid(land_valid),
      .oldest_group(land_group)
  );

  always_comb begin
    if (rst_n) begin
      // Each write lands exactly DELAY cycles after its launch
      assert (ram_we == land_valid);
      if (ram_we) assert (ram_waddr == land_group);

      // No read of a word whose write is still on its way, or lands now
      if (ram_re) assert (!in_flight);

      cover (ram_re && ram_we);
      cover (ram_re && flight_busy);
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
