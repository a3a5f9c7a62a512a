# Setup timing of one synthesized unit at the slow corner, its ports budgeted
# as in the layout flow
set out $::env(SYNTH_DIR)
set unit unit_$::env(SYNTH_UNIT)

# OpenSTA ignores the timing groups that the ASAP7 libraries put on some
# output pins, and warns about each one.
suppress_msg 1212

foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$unit.v
link_design $unit
source $::env(ROOT)/syn/pnr/constraint.sdc

# The reset net has no buffer tree before placement, so its unbuffered
# fanout is left out of this check and timed in layout instead.
set_false_path -from [get_ports rst_n]
source $::env(ROOT)/syn/synth/check.tcl
check_constraints $unit $out $reference

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $out/$unit.timing
set paths [find_timing_paths -path_delay max -group_path_count 1]
set slack [expr {[llength $paths] ? [get_property [lindex $paths 0] slack] : "none"}]
puts "synth $unit: cells [llength [get_cells -hierarchical *]]"
puts "synth $unit: macros [llength [get_cells -hierarchical -filter "ref_name =~ fake*"]]"
if {$slack eq "none"} {
  puts "synth $unit: worst setup slack none (no constrained path)"
} else {
  puts [format "synth %s: worst setup slack %.1f ps" $unit $slack]
  puts "synth $unit: worst path [get_full_name [get_property [lindex $paths 0] startpoint]] to\
[get_full_name [get_property [lindex $paths 0] endpoint]]"
}
