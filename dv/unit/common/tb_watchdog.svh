// First-failure stop and cycle watchdog of the unit testbenches
`ifndef TB_WATCHDOG_SVH
`define TB_WATCHDOG_SVH

// Keep every port connected and without a default value. Verilator 5.052
// writes a port's default into the variable connected to it at time 0, which
// cleared counts such as the eight ingest batches.
module tb_watchdog #(
    parameter string NAME = "tb",
    parameter string LABEL = NAME,
    parameter longint LIMIT = 64'd1_000_000,
    parameter longint SLOW_SCALE = 1,
    parameter string RUNS_ARG = "",
    parameter int RUNS = 1,
    parameter string STEPS_ARG = "",
    parameter int STEPS = 0,
    parameter longint STEP_CYCLES = 0,
    parameter bit HANG_TAKES_PASS = 1'b0
) (
    input logic clk,
    input int   passed,
    input int   failed,
    input bit   case_failed
);

  bit stop_on_fail;
  longint limit;
  longint cycles = 0;

  function automatic void close(input int pass_count, input int fail_count);
    if (LABEL == "") $display("%0d passed, %0d failed", pass_count, fail_count);
    else $display("%s: %0d passed, %0d failed", LABEL, pass_count, fail_count);
  endfunction

  // LIMIT is sized for RUNS runs, and a longer run raises it in proportion.
  // It also covers STEPS steps of a phase, and each further step adds
  // STEP_CYCLES.
  initial begin
    int runs = RUNS;
    int steps = STEPS;
    stop_on_fail = $test$plusargs("stop_on_fail");
    limit = LIMIT;
    if ($test$plusargs("slow")) limit *= SLOW_SCALE;
    if (RUNS_ARG != "") begin
      void'($value$plusargs({RUNS_ARG, "=%d"}, runs));
      limit = limit / RUNS * longint'(runs > RUNS ? runs : RUNS);
    end
    if (STEPS_ARG != "") begin
      void'($value$plusargs({STEPS_ARG, "=%d"}, steps));
      if (steps > STEPS) limit += STEP_CYCLES * longint'(steps - STEPS);
    end
    void'($value$plusargs("watchdog=%d", limit));
  end

  // The planted-bug runs tell the two stops apart by these messages
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (stop_on_fail && (failed != 0 || case_failed)) begin
      close(passed, failed + int'(case_failed));
      $fatal(1, "%s: stopped at the first failed check", NAME);
    end
    if (cycles == limit) begin
      close(passed - int'(HANG_TAKES_PASS), failed + 1);
      $fatal(1, "%s: watchdog expired after %0d cycles", NAME, limit);
    end
  end

  final $display("%s: %0d cycles", NAME, cycles);

endmodule

`endif
