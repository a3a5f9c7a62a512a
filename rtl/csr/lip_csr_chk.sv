`ifndef SYNTHESIS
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

  // Wait states only on the access after a CMD write with SUBMIT or UPDATE,
  // and for at most the stated bound of the slot copy
  localparam int COPY_WAIT_MAX = 73;
  logic copy_armed;
  logic [7:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_armed <= 1'b0;
      wait_count <= '0;
    end else begin
      if (psel && penable && pready) begin
        copy_armed <= pwrite && paddr == 16'h010 &&
            ((pstrb[0] && pwdata[0]) || (pstrb[0] && pwdata[1]));
      end
      wait_count <= (psel && penable && !pready) ? wait_count + 8'd1 : '0;
    end
  end

  wait_only_after_copy_request :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |-> copy_armed);

  copy_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= 8'(COPY_WAIT_MAX));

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
`endif
