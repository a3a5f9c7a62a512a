`ifndef SYNTHESIS
// Write port rules of lip_out
module lip_out_wr_chk
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    input logic [1:0] block_valid,
    input logic [1:0] block_in_ready,
    input logic [1:0] burst_valid,
    input logic [1:0] burst_in_ready,
    input logic       order_push,
    input logic       order_in_ready,
    input logic [9:0] outstanding
);

  axi_len_t w_expected[$];
  int unsigned w_beats;

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));

  // Bursts cover whole 64-byte blocks inside one 4 KB page
  a_block_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> aw_addr[5:0] == '0 && aw_len[0]);

  a_no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> 13'(aw_addr[11:0]) + 13'((32'(aw_len) + 32'd1) * BEAT_BYTES) <= 13'(PAGE_BYTES));

  a_block_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((block_valid & ~block_in_ready) == '0) && ((burst_valid & ~burst_in_ready) == '0));

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_in_ready);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> outstanding != '0);

  // W beats per burst, against the AW lengths in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_expected.delete();
      w_beats <= 0;
    end else begin
      if (aw_valid && aw_ready) w_expected.push_back(aw_len);
      if (w_valid && w_ready) begin
        if (w_expected.size() == 0) begin
          $error("%m: W beat with no burst issued");
        end else begin
          if (w_last != (w_beats == 32'(w_expected[0]))) begin
            $error("%m: w_last on beat %0d of a burst of %0d", w_beats, w_expected[0] + 1);
          end
          if (w_last) begin
            void'(w_expected.pop_front());
            w_beats <= 0;
          end else begin
            w_beats <= w_beats + 1;
          end
        end
      end
    end
  end

endmodule

bind lip_out_wr lip_out_wr_chk u_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .block_valid(block_valid),
    .block_in_ready(block_in_ready),
    .burst_valid(burst_valid),
    .burst_in_ready(burst_in_ready),
    .order_push(wr.aw_valid && wr.aw_ready),
    .order_in_ready(order_in_ready),
    .outstanding(outstanding)
);
`endif
