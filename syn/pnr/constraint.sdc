# Unit constraints for the layout flow, times in ps
set period 3000
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Port budgets
# A neighbouring unit gets 30% of the period on each side of a port. That
# leaves 40% for the few paths that pass straight through a unit, such as the
# APB read mux and the stream ready paths in lip_route.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.30 * $period}] -clock clk $inputs
set_input_delay -min 40 -clock clk $inputs
set_output_delay -max [expr {0.30 * $period}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
