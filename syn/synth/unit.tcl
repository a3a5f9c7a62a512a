# Synthesis of one unit of the elaborated block to ASAP7 cells, RAM macros as
# black boxes
yosys -import

set out $::env(SYNTH_DIR)
set unit unit_$::env(SYNTH_UNIT)
set libs $::env(SYNTH_LIBS)

foreach lib [concat $libs $::env(SYNTH_MACRO_LIBS)] {
  read_liberty -lib $lib
}
read_rtlil $out/design.il
hierarchy -top $unit

synth -top $unit -flatten -noabc
delete t:\$print

set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
yosys rename -wire
dfflibmap {*}$liberty_args {*}$dont_use
opt -purge

# Mapping with buffering and sizing, so that high-fanout nets are not left
# on one small driver for the timing check
set constr [open $out/$unit.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set script "+strash;&get,-n;&fraig,-x;&put;dc2;strash;&get,-n;&dch,-f;&nf,{D};&put;"
append script "buffer,-c;topo;stime,-c;upsize,-c;dnsize,-c"
abc -D $::env(SYNTH_PERIOD) -constr $out/$unit.constr -script $script {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

opt_clean -purge
tee -q -o $out/$unit.stat stat {*}$liberty_args
check -assert -mapped
write_verilog -noattr -noexpr $out/$unit.v
