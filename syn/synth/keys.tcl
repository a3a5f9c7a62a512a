# Each unit's own part of the elaboration, without source locations, for the
# key that ties a unit netlist to the RTL it came from
yosys -import

set out $::env(SYNTH_DIR)

read_rtlil $out/design.il
setattr -unset src
setattr -mod -unset src
design -save elaborated

set handle [open $out/units.txt]
foreach instance [split [string trim [read $handle]] "\n"] {
  design -load elaborated
  hierarchy -top unit_$instance
  write_rtlil $out/unit_$instance.il
}
close $handle
