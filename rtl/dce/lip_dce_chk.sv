`ifndef SYNTHESIS
// Raw tap, write port and busy rules of lip_dce
module lip_dce_chk
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic   start,
    input logic   stop,
    input log2n_t log2_line,
    input logic   busy,

    input logic              raw_valid,
    input logic              raw_last,
    input logic              raw_eop,
    input logic              taking,
    input logic [LOG2_N-1:0] line_pos,

    input logic     aw_valid,
    input logic     aw_ready,
    input addr_t    aw_addr,
    input axi_len_t aw_len,
    input logic     w_valid,
    input logic     w_ready,
    input beat_t    w_data,
    input strb_t    w_strb,
    input logic     w_last,
    input logic     b_valid,

    input logic              line_re,
    input logic [LOG2_N-1:0] line_raddr,
    input logic              line_we,
    input logic [LOG2_N-1:0] line_waddr,

    input logic push,
    input logic fifo_in_ready,
    input logic acc_re,
    input logic acc_we,
    input logic [LOG2_N-7:0] acc_raddr,
    input logic [LOG2_N-7:0] acc_waddr
);

  localparam int OPEN_W = 8;

  log2n_t line_log2;
  logic eop_seen;
  logic [OPEN_W-1:0] bursts_open;
  logic [OPEN_W-1:0] b_owed;

  // Pass tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_log2 <= log2n_t'(LOG2_N_MIN);
      eop_seen  <= 1'b0;
    end else begin
      if (start && !busy) begin
        line_log2 <= log2_line;
        eop_seen  <= 1'b0;
      end else if (taking && raw_eop) begin
        eop_seen <= 1'b1;
      end
    end
  end

  // Bursts whose W beats are still owed, and bursts waiting for B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_open <= '0;
      b_owed <= '0;
    end else begin
      bursts_open <= bursts_open + OPEN_W'(aw_valid && aw_ready) -
          OPEN_W'(w_valid && w_ready && w_last);
      b_owed <= b_owed + OPEN_W'(aw_valid && aw_ready) - OPEN_W'(b_valid);
    end
  end

  // Pass control
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && !stop && !busy |=> busy);

  a_size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> log2_line >= log2n_t'(LOG2_N_MIN) && log2_line <= log2n_t'(LOG2_N));

  // Raw tap, one line at a time: N_r cells of a pulse in pass A, N_p pulses
  // of a cell pair in pass S1
  a_last_at_line_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      taking |-> raw_last == (32'(line_pos) == (32'd1 << line_log2) - 32'd1));

  a_eop_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) taking && raw_eop |-> raw_last);

  a_nothing_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n) busy && eop_seen |-> !raw_valid);

  // Write port
  lip_wr_chk u_port_chk (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid)
  );

  a_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> &w_strb);

  // Busy falls only with nothing outstanding
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !aw_valid && !w_valid);

  a_busy_falls_clean :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      busy
  ) |-> bursts_open == '0 && b_owed == '0);

  // Internal queues and RAM ports
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_in_ready);

  a_line_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_re && line_we |-> line_raddr != line_waddr);

  a_acc_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) acc_re && acc_we |-> acc_raddr != acc_waddr);

endmodule

bind lip_dce lip_dce_chk #(
    .LOG2_N(LOG2_N)
) u_dce_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .stop(stop),
    .log2_line((BUILD == BUILD_CS) ? pass.ctl.prm.log2_np : pass.ctl.prm.log2_nr),
    .busy(busy),
    .raw_valid(raw.valid),
    .raw_last(raw.last),
    .raw_eop(raw.eop),
    .taking(taking),
    .line_pos(line_pos),
    .aw_valid(wr.aw_valid),
    .aw_ready(wr.aw_ready),
    .aw_addr(wr.aw_addr),
    .aw_len(wr.aw_len),
    .w_valid(wr.w_valid),
    .w_ready(wr.w_ready),
    .w_data(wr.w_data),
    .w_strb(wr.w_strb),
    .w_last(wr.w_last),
    .b_valid(wr.b_valid),
    .line_re(line_re),
    .line_raddr(line_raddr),
    .line_we(line_wr),
    .line_waddr(line_wr_addr),
    .push(push),
    .fifo_in_ready(fifo_in_ready),
    .acc_re(acc_re),
    .acc_waddr(acc_waddr),
    .acc_raddr(acc_raddr),
    .acc_we(acc_we)
);
`endif
