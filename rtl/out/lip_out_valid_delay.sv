// Valid bits delayed by LENGTH registers, cleared by reset and by clear
module lip_out_valid_delay #(
    parameter int WIDTH  = 1,
    parameter int LENGTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  logic [WIDTH-1:0] stage_q[LENGTH];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int stage = 0; stage < LENGTH; stage++) stage_q[stage] <= '0;
    end else begin
      stage_q[0] <= in;
      for (int stage = 1; stage < LENGTH; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  assign out = stage_q[LENGTH-1];

endmodule
