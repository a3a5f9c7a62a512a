// Size check of a unit netlist stand-in
module lip_gls_size_check #(
    parameter string NAME   = "",
    parameter int    LOG2_N = 0
);

  // The netlist has one size, so a testbench asking for another must stop here
  if (LOG2_N != `GLS_UNIT_LOG2_N) begin : g_size
    $fatal(1, "%s netlist is synthesized at LOG2_N %0d, not %0d", NAME, `GLS_UNIT_LOG2_N, LOG2_N);
  end

endmodule
