# Setup timing of the synthesized block at the slow corner
set out $::env(SYNTH_DIR)
set top $::env(SYNTH_TOP)

# OpenSTA ignores the timing groups that the ASAP7 libraries put on some
# output pins, and warns about each one.
suppress_msg 1212

foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top

source $::env(ROOT)/syn/pnr/constraint.sdc

# The reset net has no buffer tree before placement, so its unbuffered
# fanout is left out of this check and timed in layout instead.
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $out/timing.txt
report_tns -digits 1 >> $out/timing.txt

set leaf_cells [get_cells -hierarchical *]
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]

puts "synth $top: cells [llength $leaf_cells]"
puts "synth $top: macros [llength $macros]"
puts [format "synth %s: worst setup slack %.1f ps" $top [get_property $worst slack]]
puts "synth $top: worst path from [get_full_name [get_property $worst startpoint]]"
puts "synth $top: worst path to [get_full_name [get_property $worst endpoint]]"
