`ifndef SYNTHESIS
// Stream and framing rules of lip_fft
module lip_fft_chk
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int FLUSH_IDLE_MAX = 4
) (
    input logic     clk,
    input logic     rst_n,
    input logic     flush,
    input logic     clear,
    input fft_cfg_t cfg,
    input logic     busy,
    input logic     in_valid,
    input logic     in_ready,
    input logic     in_last,
    input logic     in_eop,
    input tag_t     in_tag,
    input cplx_t    in_data,
    input logic     out_valid,
    input logic     out_ready,
    input logic     out_last,
    input logic     out_eop,
    input tag_t     out_tag,
    input cplx_t    out_data,
    input logic     emit,
    input logic     emit_eop,
    input logic     out_fifo_ready,
    input logic     record_push,
    input logic     record_ready
);

  logic in_fire;
  logic out_fire;
  logic [LOG2_N-1:0] in_position;
  logic [LOG2_N-1:0] out_position;
  logic [LOG2_N-1:0] last_position;
  logic draining;
  logic [7:0] flush_wait;
  logic stopping;

  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign last_position = LOG2_N'((1 << cfg.log2_n) - 1);
  assign stopping = flush || clear;

  // Positions, drain and flush bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n || stopping) begin
      in_position <= '0;
      out_position <= '0;
      draining <= 1'b0;
    end else begin
      if (in_fire) in_position <= (in_position == last_position) ? '0 : in_position + LOG2_N'(1);
      if (out_fire)
        out_position <= (out_position == last_position) ? '0 : out_position + LOG2_N'(1);
      if (in_fire && in_eop) draining <= 1'b1;
      else if (emit_eop) draining <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_wait <= '0;
    else if (flush) flush_wait <= 8'd1;
    else if (flush_wait != '0 && busy) flush_wait <= flush_wait + 8'd1;
    else flush_wait <= '0;
  end

  // Handshakes
  a_out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("%m: out.valid unknown");

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_ready))
  else $error("%m: in.ready unknown");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || stopping)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ) && $stable(
      out_eop
  ) && $stable(
      out_tag
  ))
  else $error("%m: output beat changed before it was taken");

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || stopping)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_last
  ) && $stable(
      in_eop
  ) && $stable(
      in_tag
  ))
  else $error("%m: input beat changed before it was taken");

  // Framing
  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n || stopping)
      in_fire |-> in_last == (in_position == last_position))
  else $error("%m: input last not at the end of a line");

  a_in_eop :
  assert property (@(posedge clk) disable iff (!rst_n || stopping) in_fire && in_eop |-> in_last)
  else $error("%m: input eop without last");

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n || stopping)
      out_fire |-> out_last == (out_position == last_position))
  else $error("%m: output last not at the end of a line");

  a_out_eop :
  assert property (@(posedge clk) disable iff (!rst_n || stopping) out_fire && out_eop |-> out_last)
  else $error("%m: output eop without last");

  a_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (int'(cfg.log2_n) >= LOG2_N_MIN) && (int'(cfg.log2_n) <= LOG2_N))
  else $error("%m: line size out of range");

  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n || stopping) busy && $past(
      busy
  ) |-> $stable(
      cfg
  ))
  else $error("%m: configuration changed in a pass");

  // No input between the end of a pass and the entry of its last beat into the output FIFO
  a_no_input_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n || stopping) draining |-> !in_ready)
  else $error("%m: input accepted while the pass drains");

  // Internal queues never overflow
  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || stopping) emit |-> out_fifo_ready)
  else $error("%m: output FIFO overflow");

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n || stopping) record_push |-> record_ready)
  else $error("%m: line record overflow");

  a_flush_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait <= 8'(FLUSH_IDLE_MAX))
  else $error("%m: still busy %0d cycles after flush", flush_wait);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !out_valid)
  else $error("%m: output valid while idle");

endmodule
`endif
