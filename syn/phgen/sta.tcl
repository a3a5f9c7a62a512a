# Setup timing of one synthesized unit at the slow corner
set out $::env(SYN_DIR)
set top $::env(SYN_TOP)

foreach lib [concat $::env(SYN_LIBS) [glob $::env(SYN_MACRO_LIBS)]] {
  read_liberty $lib
}
read_verilog $out/${top}.v
link_design $top

create_clock -name clk -period 3000 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]

# The reset net is buffered in layout only, so its unbuffered load is not timed here
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
