# Setup timing of the linked block at the slow corner. Paths inside a unit
# are in the unit reports, so this one also lists the worst paths that start
# in one unit and end in another.
set out $::env(SYNTH_DIR)

suppress_msg 1212

foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
set handle [open $out/units.txt]
set units [split [string trim [read $handle]] "\n"]
close $handle
foreach instance $units {
  read_verilog $out/unit_$instance.v
}
read_verilog $out/lip_top.v
link_design lip_top
source $::env(ROOT)/syn/pnr/constraint.sdc
set_false_path -from [get_ports rst_n]
source $::env(ROOT)/syn/synth/check.tcl
check_constraints lip_top $out $reference

report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1 > $out/lip_top.timing
report_tns -digits 1 >> $out/lip_top.timing

proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[regexp {^(?:g_[a-z]+\.)?u_([^/]+)/} $name -> instance]} {
    return $instance
  }
  return top
}

set handle [open $out/cells.txt]
foreach {instance cell} [split [string trim [read $handle]]] {
  set unit_cell($instance) $cell
}
close $handle

set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
puts "synth lip_top: cells [llength [get_cells -hierarchical *]]"
puts "synth lip_top: macros [llength [get_cells -hierarchical -filter "ref_name =~ fake*"]]"
puts [format "synth lip_top: worst setup slack %.1f ps" [get_property $worst slack]]
puts "synth lip_top: worst path [get_full_name [get_property $worst startpoint]] to\
[get_full_name [get_property $worst endpoint]]"

# Worst path into each unit, through its input pins, so from another unit
# or from a port of the block
foreach instance $units {
  set inputs [get_pins -of_objects [get_cells $unit_cell($instance)] -filter "direction == input"]
  set paths [find_timing_paths -path_delay max -group_path_count 1 -through $inputs]
  if {[llength $paths] == 0} {
    puts "synth lip_top: into $instance no constrained path"
    continue
  }
  set path [lindex $paths 0]
  puts [format "synth lip_top: into %s from %s worst setup slack %.1f ps" $instance \
    [unit_of [get_property $path startpoint]] [get_property $path slack]]
}
