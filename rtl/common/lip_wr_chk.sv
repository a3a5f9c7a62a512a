`ifndef SYNTHESIS
// Write port rules that every lip_wr_if source keeps
module lip_wr_chk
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
    input logic     b_valid
);

  localparam int BEAT_OFFSET_W = $clog2(BEAT_BYTES);

  axi_len_t lengths[$];
  int unsigned beat;
  int unsigned b_owed;
  int w_owed;
  logic aw_take;
  logic w_take;

  assign aw_take = aw_valid && aw_ready;
  assign w_take  = w_valid && w_ready;

  // Handshakes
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

  // Bursts of whole beats inside one 4 KB page
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> aw_addr[BEAT_OFFSET_W-1:0] == '0);

  a_no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> 32'(aw_addr[11:0]) + (32'(aw_len) + 32'd1) * BEAT_BYTES <= PAGE_BYTES);

  // A response only for a burst that was issued
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_owed != 0);

  // W valid no earlier than its AW
  always_ff @(posedge clk) begin
    if (!rst_n) w_owed <= 0;
    else w_owed <= w_owed + 32'(aw_take) - 32'(w_take && w_last);
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_owed > 0);

  // W beats against the AW lengths in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lengths.delete();
      beat   <= 0;
      b_owed <= 0;
    end else begin
      b_owed <= b_owed + 32'(aw_take) - 32'(b_valid);

      if (w_take) begin
        if (lengths.size() != 0) begin
          if (w_last != (beat == 32'(lengths[0])) || beat > 32'(lengths[0])) begin
            $error("%m: w_last %0b on beat %0d of a burst of %0d", w_last, beat,
                   32'(lengths[0]) + 1);
          end
          if (w_last) void'(lengths.pop_front());
        end else begin
          $error("%m: W beat with no burst issued");
        end
        beat <= w_last ? 0 : beat + 1;
      end

      if (aw_take) lengths.push_back(aw_len);
    end
  end

endmodule
`endif
