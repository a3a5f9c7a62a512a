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
  // the azimuth stage and writes it as it leaves the line.
  logic in_flight;
  logic land_valid;
  logic [LOG2_N-1:0] land_group;

  // verilator lint_off PINCONNECTEMPTY
  lip_out_power_line_chk #(
      .LOG2_N(LOG2_N)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(launch_valid && launch_carry),
      .push_group(launch_group),
      .probe_group(ram_raddr),
      .hit(in_flight),
      .occupied(),
      .oldest_valid(land_valid),
      .oldest_group(land_group)
  );
  // verilator lint_on PINCONNECTEMPTY

  // A group enters the power path again only after the write of its
  // previous launch has landed, which is what keeps the reads below clear of
  // the writes
  logic repeated;

  // verilator lint_off PINCONNECTEMPTY
  lip_out_power_line_chk #(
      .LOG2_N(LOG2_N)
  ) u_recent (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(in_valid && in_launch),
      .push_group(in_group),
      .probe_group(in_group),
      .hit(repeated),
      .occupied(),
      .oldest_valid(),
      .oldest_group()
  );
  // verilator lint_on PINCONNECTEMPTY

  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_launch && !flush |-> !repeated);

  // A group word is never read in the cycle it is written
  a_accumulator_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we && ram_re |-> ram_waddr != ram_raddr);

  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we == land_valid && (!ram_we || ram_waddr == land_group));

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

  // A sample that lip_out takes in its stop cycle enters in the first flush
  // cycle, and the flush drops it and clears the timer
  a_busy_with_input :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !flush |=> busy);

  // Samples that met the first cycle of a flush. The top-level stop tests
  // read this count to show that a stop landed on a sample.
  // verilator lint_off UNUSEDSIGNAL
  int unsigned sample_at_flush;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) sample_at_flush <= 0;
    else if (in_valid && flush) sample_at_flush <= sample_at_flush + 1;
  end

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
