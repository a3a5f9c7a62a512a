// Fixed delay line of LENGTH registers
module lip_delay #(
    parameter int WIDTH  = 1,
    parameter int LENGTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  logic [WIDTH-1:0] stage_q[LENGTH];

  always_ff @(posedge clk) begin
    stage_q[0] <= in;
    for (int stage = 1; stage < LENGTH; stage++) stage_q[stage] <= stage_q[stage-1];
  end

  assign out = stage_q[LENGTH-1];

endmodule
