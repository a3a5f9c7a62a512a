`ifndef SYNTHESIS
// Bank and output rules of the RCMC shift words
module lip_phgen_shift_chk
  import lip_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        store,
    input logic        store_bank,
    input logic [ 1:0] bank_full,
    input logic        shift_valid,
    input logic        shift_ready,
    input logic [95:0] shift_start,
    input logic [63:0] shift_slope,
    input tag_t        shift_tag
);

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> !bank_full[store_bank])
  else $error("%m: geometry stored into bank %0d before its words left", store_bank);

  lip_handshake_chk #(
      .WIDTH(96 + 64 + TAG_W)
  ) u_shift_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(shift_valid),
      .ready(shift_ready),
      .data ({shift_start, shift_slope, shift_tag})
  );

endmodule

bind lip_phgen_shift lip_phgen_shift_chk u_shift_chk (
    .clk        (clk),
    .rst_n      (rst_n && !clear),
    .store      (store),
    .store_bank (store_bank),
    .bank_full  (bank_full),
    .shift_valid(shift.valid),
    .shift_ready(shift.ready),
    .shift_start(shift.start),
    .shift_slope(shift.slope),
    .shift_tag  (shift.tag)
);
`endif
