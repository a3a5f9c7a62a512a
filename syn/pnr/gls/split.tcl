# Netlists of the whole-block gate-level runs. Units in GLS_RTL_UNITS are
# written back from the elaboration that make synth mapped, at the same
# parameters. The other units stay gates, as they are for Icarus and
# flattened onto the cell functions of the Liberty files for Verilator.
yosys -import

set dir $::env(GLS_SYNTH_DIR)
set out $::env(GLS_DIR)
set rtl_units $::env(GLS_RTL_UNITS)

set units {}
set handle [open $dir/units.txt]
foreach unit [split [string trim [read $handle]] "\n"] {
  lappend units $unit
}
close $handle

# Units kept at RTL
foreach file $::env(GLS_MACROS) {
  read_verilog -sv -lib $file
}
read_rtlil $dir/design.il
delete lip_top
foreach unit $units {
  if {[lsearch -exact $rtl_units $unit] < 0} {
    delete unit_$unit
  }
}
# write_verilog has no form for bitwise muxes
bwmuxmap
write_verilog -noattr $out/rtl_units.v
design -reset

# Gate units for Icarus
set handle [open $out/gate_files.txt w]
puts $handle $dir/lip_top.v
foreach unit $units {
  if {[lsearch -exact $rtl_units $unit] < 0} {
    puts $handle $dir/unit_$unit.v
  }
}
close $handle

# Gates on the Liberty cell functions for Verilator, which cannot take the
# PDK models of this many cells in memory
foreach lib $::env(GLS_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach file $::env(GLS_MACROS) {
  read_verilog -sv -lib $file
}
read_verilog -lib $out/rtl_units.v
read_verilog $dir/lip_top.v
foreach unit $units {
  if {[lsearch -exact $rtl_units $unit] < 0} {
    read_verilog $dir/unit_$unit.v
  }
}
hierarchy -check -top lip_top
flatten -noscopeinfo
yosys rename -hide w:* x:* %d
opt_clean -purge
hierarchy -top lip_top
tee -q -o $out/gates.stat stat
write_verilog -noattr $out/gates_flat.v
