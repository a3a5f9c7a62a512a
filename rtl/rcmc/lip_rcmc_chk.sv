`ifndef SYNTHESIS
// Stream rules, framing and line tags of lip_rcmc
module lip_rcmc_chk
  import lip_pkg::*;
#(
    parameter int PAIR_W = 14,
    parameter int FILL_W = 7,
    parameter int LIMIT  = 48
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               stop,
    input logic               clear,
    input logic               active,
    input logic  [PAIR_W-1:0] line_pairs,
    input logic               in_valid,
    input logic               in_ready,
    input cplx_t [       1:0] in_data,
    input logic               in_last,
    input tag_t               in_tag,
    input logic               shift_valid,
    input logic               shift_ready,
    input logic  [      95:0] shift_start,
    input logic  [      63:0] shift_slope,
    input tag_t               shift_tag,
    input logic               out_valid,
    input logic               out_ready,
    input cplx_t [       1:0] out_data,
    input logic               out_last,
    input logic               out_eop,
    input tag_t               out_tag,
    input logic               advance,
    input logic               issue,
    input logic  [FILL_W-1:0] fill,
    input logic               fifo_push,
    input logic               fifo_in_ready,
    input logic               shifted_valid,
    input logic  [       6:0] offset_lane0,
    input logic  [       6:0] offset_lane1
);

  localparam int TAG_SLOTS = 64;

  logic in_fire;
  logic shift_fire;
  logic out_fire;
  logic [1:0] in_bin;
  logic [PAIR_W-1:0] in_pair;
  logic [1:0] out_bin;
  logic [PAIR_W-1:0] out_pair;
  logic [31:0] data_lines;
  logic [31:0] shift_lines;
  logic data_line_start;
  tag_t data_tags[TAG_SLOTS];
  tag_t shift_tags[TAG_SLOTS];

  // A stop flushes both sides, so valid may drop without a transfer
  logic stop_q;
  logic stream_rst_n;

  always_ff @(posedge clk) stop_q <= stop;
  assign stream_rst_n = rst_n && !stop && !stop_q;

  assign in_fire = in_valid && in_ready;
  assign shift_fire = shift_valid && shift_ready;
  assign out_fire = out_valid && out_ready;
  assign data_line_start = in_fire && in_pair == '0;

  // Position of the next beat on each side
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      in_bin <= '0;
      in_pair <= '0;
      out_bin <= '0;
      out_pair <= '0;
      data_lines <= '0;
      shift_lines <= '0;
    end else begin
      if (in_fire) begin
        in_bin <= in_bin + 2'd1;
        if (in_bin == 2'd3) in_pair <= (in_pair == line_pairs - 1'b1) ? '0 : in_pair + 1'b1;
      end
      if (out_fire) begin
        out_bin <= out_bin + 2'd1;
        if (out_bin == 2'd3) out_pair <= (out_pair == line_pairs - 1'b1) ? '0 : out_pair + 1'b1;
      end
      if (data_line_start) data_lines <= data_lines + 1;
      if (shift_fire) shift_lines <= shift_lines + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_line_start) data_tags[data_lines[5:0]] <= in_tag;
    if (shift_fire) shift_tags[shift_lines[5:0]] <= shift_tag;
  end

  // Framing
  a_in_bin :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_tag[1:0] == in_bin)
  else $error("%m: input tag %0h on a beat of bin %0d", in_tag, in_bin);

  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire |-> in_last == (in_bin == 2'd3 && in_pair == line_pairs - 1'b1))
  else $error("%m: input last %0b at pair %0d bin %0d", in_last, in_pair, in_bin);

  a_out_bin :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_tag[1:0] == out_bin)
  else $error("%m: output tag %0h on a beat of bin %0d", out_tag, out_bin);

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> out_last == (out_bin == 2'd3 && out_pair == line_pairs - 1'b1))
  else $error("%m: output last %0b at pair %0d bin %0d", out_last, out_pair, out_bin);

  a_out_eop :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_eop |-> out_last)
  else $error("%m: eop away from the end of a group");

  a_in_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready || shift_ready) |-> active)
  else $error("%m: ready outside a pass");

  // Shift and data lines carry the same tag, in the same order
  a_shift_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_fire && shift_lines < data_lines |-> shift_tag == data_tags[shift_lines[5:0]])
  else $error("%m: shift tag %0h for line %0d", shift_tag, shift_lines);

  a_data_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_line_start && data_lines < shift_lines |-> in_tag == shift_tags[data_lines[5:0]])
  else $error("%m: data tag %0h for line %0d", in_tag, data_lines);

  a_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_lines - shift_lines < TAG_SLOTS || shift_lines - data_lines < TAG_SLOTS)
  else $error("%m: shift and data lines %0d apart", data_lines - shift_lines);

  // The pipeline clears one cycle after a stop or the last output beat, so
  // no pass may start in that cycle
  logic end_q;

  always_ff @(posedge clk) end_q <= out_fire && out_eop;

  a_start_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !stop_q && !end_q)
  else $error("%m: pass started while the pipeline clears");

  // Outside reset the pipeline clears only in those two cycles
  a_clear_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> stop_q || end_q)
  else $error("%m: pipeline cleared without a stop or a pass end");

  // Pipeline invariants
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FILL_W'(LIMIT))
  else $error("%m: input %0d pairs ahead", fill);

  a_issue_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> advance)
  else $error("%m: issue without the enable");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("%m: output FIFO overrun");

  a_offset_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      shifted_valid |-> offset_lane1 - offset_lane0 <= 7'd1)
  else $error("%m: lane offsets %0d and %0d", offset_lane0, offset_lane1);

  // Handshakes
  lip_handshake_chk #(
      .WIDTH(2 * CPLX_W + TAG_W + 1)
  ) u_in_chk (
      .clk  (clk),
      .rst_n(stream_rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data ({in_data, in_tag, in_last})
  );

  lip_handshake_chk #(
      .WIDTH(96 + 64 + TAG_W)
  ) u_shift_chk (
      .clk  (clk),
      .rst_n(stream_rst_n),
      .valid(shift_valid),
      .ready(shift_ready),
      .data ({shift_start, shift_slope, shift_tag})
  );

  lip_handshake_chk #(
      .WIDTH(2 * CPLX_W + TAG_W + 1)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(stream_rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data ({out_data, out_tag, out_last})
  );

endmodule

bind lip_rcmc lip_rcmc_chk #(
    .PAIR_W(PAIR_W),
    .FILL_W(FILL_W),
    .LIMIT (LIMIT)
) u_rcmc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (pass.ctl.start),
    .stop         (pass.ctl.stop),
    .clear        (clear),
    .active       (active),
    .line_pairs   (line_pairs),
    .in_valid     (in.valid),
    .in_ready     (in.ready),
    .in_data      (in.data),
    .in_last      (in.last),
    .in_tag       (in.tag),
    .shift_valid  (shift.valid),
    .shift_ready  (shift.ready),
    .shift_start  (shift.start),
    .shift_slope  (shift.slope),
    .shift_tag    (shift.tag),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_data     (out.data),
    .out_last     (out.last),
    .out_eop      (out.eop),
    .out_tag      (out.tag),
    .advance      (advance),
    .issue        (issue),
    .fill         (fill),
    .fifo_push    (fifo_push),
    .fifo_in_ready(fifo_in_ready),
    .shifted_valid(shifted_valid),
    .offset_lane0 (offset[0]),
    .offset_lane1 (offset[1])
);
`endif
