# Slack per corner and unrouted nets of a finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set unit $::env(DESIGN_NICKNAME)
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set ws [sta::worst_slack -corner $corner $flag]
    set tns [sta::total_negative_slack -corner $corner $flag]
    puts [format "signoff %s %s %s ws %.1f tns %.1f" $unit $corner $check $ws $tns]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff $unit unrouted $unrouted"
