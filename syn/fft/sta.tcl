# Setup timing of the synthesized lip_fft at the slow corner, with the layout SDC
set out $::env(SYN_DIR)

foreach lib [concat $::env(SYN_LIBS) [glob $::env(SYN_MACRO_LIBS)]] {
  read_liberty $lib
}
read_verilog $out/lip_fft_syn.v
link_design lip_fft_syn

source $::env(ROOT)/syn/pnr/constraint.sdc

# The reset net is buffered in layout only, so its unbuffered load is not timed here
set_false_path -from [get_ports rst_n]

source $::env(ROOT)/syn/synth/check.tcl
check_constraints lip_fft_syn $out $reference

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
