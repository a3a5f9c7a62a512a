# Unit constraints for the layout flow, times in ps
set period 3000
create_clock -name clk -period $period [get_ports clk]

# Neighbouring units
# In the SoC the register on the far side of every port hangs on the same
# clock tree as this unit, so ports are timed against a virtual clock of the
# same period that arrives one clock insertion delay late. 215 ps is the
# fast-corner insertion delay of lip_axi. The clock tree reports of the unit
# layouts put the earliest register at 150 to 190 ps at BC and the latest at
# 270 to 350 ps at WC. One figure cannot follow both corners, so it sits
# between them. A lower one adds hold buffers on inputs at WC and a higher
# one on outputs at BC. It is source latency because the flow propagates every
# clock after the tree is built and drops network latency then. Before the
# tree exists clk gets the same figure as ideal latency, so the budgets below
# mean the same thing in synthesis and in the layout.
set insertion 215
create_clock -name vclk -period $period
set_clock_latency -source $insertion [get_clocks vclk]
set_clock_latency $insertion [get_clocks clk]
set_clock_uncertainty -setup 50 [get_clocks {clk vclk}]

# Port budgets
# A neighbouring unit gets 30% of the period on each side of a port. That
# leaves 40% for the few paths that pass straight through a unit, such as the
# APB read mux and the stream ready paths in lip_route.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.30 * $period}] -clock vclk $inputs
set_input_delay -min 40 -clock vclk $inputs
set_output_delay -max [expr {0.30 * $period}] -clock vclk [all_outputs]
set_output_delay -min 0 -clock vclk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
