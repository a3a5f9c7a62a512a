// APB4 protocol checks on the register port, bound into lip_csr
module lip_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);

  // Requester side
  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  no_strobe_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'd0);

  // Completer side
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready);

  access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  read_data_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable && !pwrite) |-> prdata == 32'd0);

endmodule

bind lip_csr lip_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .prdata(apb.prdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr)
);
