// Recent launches of accumulator groups, for the power checker and the power proof
module lip_out_power_line_chk
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int DEPTH  = RAM_RD_LAT + 2 * FP_ADD_LAT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic [LOG2_N-1:0] push_group,
    input logic [LOG2_N-1:0] probe_group,
    output logic hit,
    output logic occupied,
    output logic oldest_valid,
    output logic [LOG2_N-1:0] oldest_group
);

  // A flush drops every launch still in the power path, so it empties the
  // line as well
  logic [DEPTH-1:0] line_valid;
  logic [DEPTH-1:0][LOG2_N-1:0] line_group;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) line_valid <= '0;
    else line_valid <= {line_valid[DEPTH-2:0], push};
    line_group <= {line_group[DEPTH-2:0], push_group};
  end

  always_comb begin
    hit = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (line_valid[i] && line_group[i] == probe_group) hit = 1'b1;
    end
  end

  assign occupied = line_valid != '0;
  assign oldest_valid = line_valid[DEPTH-1];
  assign oldest_group = line_group[DEPTH-1];

endmodule
