// Two-entry skid buffer. in_ready and every output come straight from
// registers, so it breaks both the data and the backpressure paths.
// RESET_OUT clears out_data in reset, where it drives a port that must be
// known after reset (AXI IDs, lengths and last).
module lip_skid #(
    parameter int WIDTH = 32,
    parameter bit RESET_OUT = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic push;
  logic load_out;

  assign in_ready = !skid_valid;
  assign push = in_valid && in_ready;
  assign load_out = !out_valid || out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (load_out) begin
      out_valid <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (RESET_OUT && !rst_n) out_data <= '0;
    else if (load_out && (skid_valid || push)) out_data <= skid_valid ? skid_data : in_data;
    if (!load_out && push) skid_data <= in_data;
  end

endmodule
