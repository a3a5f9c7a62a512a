# Constraint check for the timing scripts
proc check_constraints {design out reference} {
  # The port delays must hang on the clock pin of a flip-flop on clk
  set reference_cell [get_property [get_cells -of_objects $reference] ref_name]
  puts "synth $design: ports timed from [get_full_name $reference] ($reference_cell)"
  if {![get_property $reference is_register_clock] || [string match fake* $reference_cell]
      || [get_full_name [get_property $reference clocks]] ne "clk"} {
    puts "synth $design: port reference is not a flip-flop clock pin on clk"
    exit 1
  }

  # No port or endpoint may be left without a constraint
  if {[check_setup -verbose > $out/$design.check]} {
    return
  }

  # The reset false path leaves an output that follows rst_n alone with no
  # timed path (m_axi_bready and m_axi_rready of lip_axi). Such an endpoint
  # is accepted and named, and anything else that check_setup reports fails.
  set handle [open $out/$design.check]
  set lines [split [read $handle] "\n"]
  close $handle
  set failed 0
  set kind ""
  foreach line $lines {
    if {[regexp {^Warning: There (?:is|are) [0-9]+ (.*)\.$} $line -> kind]} {
      if {![string match "unconstrained endpoint*" $kind]} {
        set failed 1
      }
    } elseif {[regexp {^\s+(\S+)$} $line -> name] && [string match "unconstrained endpoint*" $kind]} {
      set endpoint [get_ports -quiet $name]
      if {$endpoint eq ""} {
        set endpoint [get_pins -quiet $name]
      }
      set starts {}
      if {$endpoint ne ""} {
        foreach start [get_fanin -to $endpoint -startpoints_only -flat] {
          lappend starts [get_full_name $start]
        }
      }
      if {$starts eq "rst_n"} {
        puts "synth $design: $name follows rst_n alone, left out with the reset"
      } else {
        set failed 1
      }
    } elseif {[string trim $line] ne ""} {
      set failed 1
    }
  }
  if {$failed} {
    puts "synth $design: constraints incomplete, see $out/$design.check"
    exit 1
  }
}
