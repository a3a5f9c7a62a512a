// Cover points of the register port
module lip_csr_cov (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready
);

  // An access held for a slot copy, and the held access completing
  logic held_before;

  always_ff @(posedge clk) begin
    if (!rst_n) held_before <= 1'b0;
    else held_before <= psel && penable && !pready;
  end

  csr_read_held: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pwrite && !pready);
  csr_write_held: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pwrite && !pready);
  csr_held_access_done: cover property (@(posedge clk) disable iff (!rst_n)
      held_before && psel && penable && pready);

endmodule

bind lip_csr lip_csr_cov u_csr_cov (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .pready(apb.pready)
);
