# Setup timing of one synthesized unit at the slow corner, with the layout constraints
set out $::env(SYN_DIR)
set top $::env(SYN_TOP)

foreach lib [concat $::env(SYN_LIBS) [glob $::env(SYN_MACRO_LIBS)]] {
  read_liberty $lib
}
read_verilog $out/${top}.v
link_design $top

source $::env(ROOT)/syn/pnr/constraint.sdc

# The reset net is buffered in layout only, so its unbuffered load is not timed here
set_false_path -from [get_ports rst_n]

source $::env(ROOT)/syn/synth/check.tcl
check_constraints $top $out $reference

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
