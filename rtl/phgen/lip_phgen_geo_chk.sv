`ifndef SYNTHESIS
// Fixed latency of one geometry engine
module lip_phgen_geo_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic done
);

  // The full-rate bounds of pass C and S2 are worked out for this latency,
  // so every bin must take exactly this many cycles
  localparam int CYCLES = 214;
  localparam int AGE_W = $clog2(CYCLES + 1);

  // Cycles since start
  logic running;
  logic [AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      age <= '0;
    end else if (start) begin
      running <= 1'b1;
      age <= AGE_W'(1);
    end else if (running) begin
      age <= age + 1'b1;
      if (done) running <= 1'b0;
    end
  end

  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) running && age == AGE_W'(CYCLES) |-> done)
  else $error("%m: no done %0d cycles after start", CYCLES);

  a_done_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> running && age == AGE_W'(CYCLES))
  else $error("%m: done after %0d cycles, not %0d", age, CYCLES);

endmodule

bind lip_phgen_geo lip_phgen_geo_chk u_geo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .done (done)
);
`endif
