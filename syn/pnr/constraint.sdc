# Unit constraints for the layout flow, times in ps
set period 3000
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Neighbouring units
# The register on the far side of every port hangs on the same clock tree as
# this unit's own flip-flops, so port delays are taken from the clock pin of
# one of them. After clock tree synthesis that pin follows the tree at each
# corner, as the neighbour would, while a fixed virtual clock latency could
# only sit between the corners. The flop is the first by name, RAM macros
# left out, so that every read of this file picks the same pin.
# clk has no ideal latency, because OpenSTA leaves the ideal latency of the
# reference pin out of input delays but keeps it in output delays.
set flops {}
foreach flop [get_cells [all_registers -edge_triggered -clock clk -cells] -filter "ref_name !~ fake*"] {
  dict set flops [get_full_name $flop] $flop
}
set reference [get_pins -of_objects [dict get $flops [lindex [lsort [dict keys $flops]] 0]] -filter "is_clock"]

# Port budgets
# A neighbouring unit gets 30% of the period on each side of a port. That
# leaves 40% for the few paths that pass straight through a unit, such as the
# APB read mux and the stream ready paths in lip_route.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.30 * $period}] -clock clk -reference_pin $reference $inputs
set_input_delay -min 40 -clock clk -reference_pin $reference $inputs
set_output_delay -max [expr {0.30 * $period}] -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min 0 -clock clk -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
