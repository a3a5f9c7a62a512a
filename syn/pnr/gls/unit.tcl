# One unit netlist of make synth flattened onto the cell functions of the
# Liberty files, for its unit testbench in Verilator
yosys -import

foreach lib $::env(GLS_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach file $::env(GLS_MACROS) {
  read_verilog -sv -lib $file
}
read_verilog $::env(GLS_NETLIST)
hierarchy -check -top unit_$::env(GLS_INSTANCE)
flatten -noscopeinfo
yosys rename -hide w:* x:* %d
opt_clean -purge
yosys rename unit_$::env(GLS_INSTANCE) lip_$::env(GLS_UNIT)_gates
tee -q -o $::env(GLS_DIR)/gates.stat stat
write_verilog -noattr $::env(GLS_DIR)/gates.v
