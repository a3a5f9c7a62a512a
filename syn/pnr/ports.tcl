# Slack of a finished layout with its ports timed under other constraints
# One mode per run (PORTS_MODE). OpenSTA 3.1 crashes when port delays with a
# reference pin are removed, so every mode but written loads the layout's
# constraints without their port delays (PORTS_SDC) and sets its own.
source $::env(SCRIPTS_DIR)/load.tcl
set mode $::env(PORTS_MODE)
load_design 6_final.odb $::env(PORTS_SDC)
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set unit $::env(DESIGN_NICKNAME)
set period 3000
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

proc ps {seconds} { return [expr {$seconds * 1e12}] }

# Clock arrival at every flip-flop per corner
set clock_pins {}
foreach flop [get_cells [all_registers -edge_triggered -clock clk -cells] -filter "ref_name !~ fake*"] {
  foreach pin [get_pins -of_objects $flop -filter "is_clock"] {
    lappend clock_pins [get_full_name $pin]
  }
}
foreach corner {WC BC} {
  foreach end [find_timing_paths -path_delay min -corner $corner -to [all_registers -data_pins] \
                 -group_path_count 1000000 -endpoint_path_count 1] {
    set clock_path [$end target_clk_path]
    set arrival($corner,[get_full_name [$clock_path pin]]) [ps [$clock_path arrival]]
  }
}
set ranked {}
foreach pin $clock_pins {
  if {[info exists arrival(BC,$pin)] && [info exists arrival(WC,$pin)]} {
    lappend ranked [list $pin $arrival(BC,$pin)]
  }
}
set ranked [lsort -real -index 1 $ranked]
set earliest [lindex $ranked 0 0]
set latest [lindex $ranked end 0]
set first [lindex [lsort $clock_pins] 0]
foreach {name pin} [list earliest $earliest latest $latest first $first] {
  puts [format "ports %s %s flop %s clock WC %.1f BC %.1f" $unit $name $pin $arrival(WC,$pin) $arrival(BC,$pin)]
}

proc report_mode {unit mode} {
  foreach corner {WC BC} {
    foreach {check flag delay} {setup -max max hold -min min} {
      set ws [sta::worst_slack -corner $corner $flag]
      set tns [sta::total_negative_slack -corner $corner $flag]
      set failing {}
      foreach end [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                     -group_path_count 1000000 -endpoint_path_count 1] {
        if {[$end slack] < 0} {
          dict set failing [get_full_name [$end pin]] 1
        }
      }
      puts [format "ports %s %s %s %s ws %.1f tns %.1f failing endpoints %d" $unit $mode $corner $check \
        $ws $tns [dict size $failing]]
    }
  }
}

proc from_pins {inputs outputs period input_pin output_pin} {
  set_input_delay -max [expr {0.30 * $period}] -clock clk -reference_pin [get_pins $input_pin] $inputs
  set_input_delay -min 40 -clock clk -reference_pin [get_pins $input_pin] $inputs
  set_output_delay -max [expr {0.30 * $period}] -clock clk -reference_pin [get_pins $output_pin] $outputs
  set_output_delay -min 0 -clock clk -reference_pin [get_pins $output_pin] $outputs
}

# Constraints as the layout was made, a virtual clock 215 ps late at both
# corners, the clock pin of the first flop, or the earliest flop's for inputs
# and the latest flop's for outputs
switch $mode {
  written {}
  vclk {
    create_clock -name vclk -period $period
    set_clock_latency -source 215 [get_clocks vclk]
    set_clock_uncertainty -setup 50 [get_clocks vclk]
    set_input_delay -max [expr {0.30 * $period}] -clock vclk $inputs
    set_input_delay -min 40 -clock vclk $inputs
    set_output_delay -max [expr {0.30 * $period}] -clock vclk $outputs
    set_output_delay -min 0 -clock vclk $outputs
  }
  first { from_pins $inputs $outputs $period $first $first }
  split { from_pins $inputs $outputs $period $earliest $latest }
  default { error "unknown PORTS_MODE $mode" }
}
report_mode $unit $mode
