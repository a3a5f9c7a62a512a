# Hold timing of the linked block at the fast corner, on every path that
# enters a unit from another unit
set out $::env(SYNTH_DIR)

suppress_msg 1212

proc fail {text} {
  puts "synth lip_top: hold check failed, $text"
  exit 1
}

# Fast-corner cells and the RAM macros, whose Liberty files have one corner
foreach lib [concat $::env(SYNTH_HOLD_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  if {![file readable $lib]} {
    fail "no library $lib"
  }
  read_liberty $lib
}
set handle [open $out/units.txt]
set units [split [string trim [read $handle]] "\n"]
close $handle
foreach netlist [concat [lmap instance $units {string cat unit_ $instance .v}] lip_top.v] {
  if {![file readable $out/$netlist]} {
    fail "no netlist $out/$netlist"
  }
  read_verilog $out/$netlist
}
link_design lip_top

# The clock stays ideal, so every flip-flop and macro is clocked at the same
# time, as the unit constraints assume. The block's own ports face the SoC,
# not a unit, so paths from and to them are left out.
source $::env(ROOT)/syn/pnr/constraint.sdc
set_false_path -hold -from [delete_from_list [all_inputs] [get_ports clk]]
set_false_path -hold -to [all_outputs]

proc ps {value} {
  return [format %.1f $value]
}

# OpenSTA gives INF where no path is timed
set none 1e30
proc value {pin property} {
  set value [get_property $pin $property]
  return [expr {$value eq "INF" ? $::none : $value}]
}

proc unit_of {pin} {
  if {[regexp {^(?:g_[a-z]+\.)?u_([^/]+)/} [get_full_name $pin] -> instance]} {
    return $instance
  }
  return ports
}

set handle [open $out/cells.txt]
foreach {instance cell} [split [string trim [read $handle]]] {
  set unit_cell($instance) $cell
}
close $handle

# Each unit input is followed to the cell pins it drives inside the unit.
# Their slack is that of the worst path through the input, and their
# arrival is the input's, as there is no wire delay.
set boundary_loads {}
set unused 0
set no_launch 0
set no_check 0
set worst_slack ""
set earliest ""
set early_pins 0
set timed_pins 0
foreach instance $units {
  set cell $unit_cell($instance)
  foreach pin [get_pins -of_objects [get_cells $cell] -filter "direction == input"] {
    set port [string range [get_full_name $pin] [string length $cell/] end]
    if {$port eq "clk"} {
      continue
    }
    set loads {}
    foreach load [get_fanout -from $pin -pin_levels 1 -flat] {
      if {[string match $cell/* [get_full_name $load]] && [get_property $load direction] eq "input"} {
        lappend loads $load
      }
    }
    if {$loads eq ""} {
      incr unused
      continue
    }
    set slack $none
    set arrival $none
    foreach load $loads {
      set slack [expr {min($slack, [value $load slack_min])}]
      set arrival [expr {min($arrival, [value $load arrival_min_rise], [value $load arrival_min_fall])}]
    }
    # Driven from the block's ports or from constants only
    if {$arrival == $none} {
      incr no_launch
      continue
    }
    incr timed_pins
    if {$arrival < 40.0} {
      incr early_pins
    }
    lappend boundary_loads {*}$loads
    if {$earliest eq "" || $arrival < $earliest} {
      set earliest $arrival
      set earliest_pin [get_full_name $pin]
    }
    if {$slack == $none} {
      incr no_check
      continue
    }
    if {$worst_slack eq "" || $slack < $worst_slack} {
      set worst_slack $slack
      set worst_pin $pin
      set worst_load [lindex $loads 0]
      foreach load $loads {
        if {[value $load slack_min] == $slack} {
          set worst_load $load
        }
      }
    }

    # Port groups by interface, or by port name without the bit index
    regsub {[.\[].*$} $port {} group
    set key "$instance $group"
    if {![info exists group_slack($key)] || $slack < $group_slack($key)} {
      set group_slack($key) $slack
      set group_worst($key) $loads
    }
    if {![info exists group_arrival($key)] || $arrival < $group_arrival($key)} {
      set group_arrival($key) $arrival
    }
    incr group_pins($key)
  }
}

foreach key [lsort [array names group_slack]] {
  set senders {}
  foreach start [get_fanin -to $group_worst($key) -startpoints_only -flat] {
    lappend senders [unit_of $start]
  }
  set senders [lsort -unique $senders]
  puts "synth lip_top: hold into $key worst slack [ps $group_slack($key)] ps,\
earliest arrival [ps $group_arrival($key)] ps, $group_pins($key) inputs, from [join $senders ,]"
}

if {$worst_slack eq ""} {
  fail "no unit input reaches a hold check"
}
set endpoints 0
foreach endpoint [get_fanout -from $boundary_loads -endpoints_only -flat] {
  if {![get_property $endpoint is_port]} {
    incr endpoints
  }
}
report_checks -path_delay min -through $worst_load -format full_clock -digits 1 > $out/lip_top.hold
puts "synth lip_top: hold earliest arrival at a unit input [ps $earliest] ps ($earliest_pin),\
$early_pins of $timed_pins inputs before 40 ps"
puts "synth lip_top: hold inputs $timed_pins from units, $no_check of them reach no hold check,\
$no_launch from block ports or constants only, $unused unused"
puts "synth lip_top: hold worst slack [ps $worst_slack] ps at [get_full_name $worst_pin] over\
$endpoints boundary endpoints"
