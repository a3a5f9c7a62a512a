`ifndef SYNTHESIS
// Valid/ready rules for one stream port: once raised, valid stays high and
// data stays put until the transfer
module lip_handshake_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_data_stable;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        data
    );
  endproperty

  property p_valid_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        valid
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (p_data_stable)
  else $error("%m: data changed while valid and not ready");

  a_valid_known :
  assert property (p_valid_known)
  else $error("%m: valid unknown");

endmodule
`endif
