// Fixed delay line of LENGTH registers, cleared by reset or clear if RESET
module lip_out_delay #(
    parameter int WIDTH = 1,
    parameter int LENGTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  logic [WIDTH-1:0] stage_q[LENGTH];

  if (RESET) begin : g_reset
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        for (int stage = 0; stage < LENGTH; stage++) stage_q[stage] <= '0;
      end else begin
        stage_q[0] <= in;
        for (int stage = 1; stage < LENGTH; stage++) stage_q[stage] <= stage_q[stage-1];
      end
    end
  end else begin : g_plain
    always_ff @(posedge clk) begin
      stage_q[0] <= in;
      for (int stage = 1; stage < LENGTH; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  assign out = stage_q[LENGTH-1];

endmodule
