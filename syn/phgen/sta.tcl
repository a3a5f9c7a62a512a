# Setup timing of one synthesized unit at the slow corner, with the layout SDC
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

# Every port delay hangs on this pin, and a port without a delay is listed here
puts "reference pin [get_full_name $reference]"
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
