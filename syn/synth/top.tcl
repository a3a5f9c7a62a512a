# The top level's own logic, with every unit a black box
yosys -import

set out $::env(SYNTH_DIR)
set libs $::env(SYNTH_LIBS)

foreach lib [concat $libs $::env(SYNTH_MACRO_LIBS)] {
  read_liberty -lib $lib
}
read_rtlil $out/design.il
set handle [open $out/units.txt]
foreach instance [split [string trim [read $handle]] "\n"] {
  blackbox unit_$instance
}
close $handle
hierarchy -top lip_top

synth -top lip_top -noabc
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
dfflibmap {*}$liberty_args {*}$dont_use
abc -D $::env(SYNTH_PERIOD) {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
select lip_top
write_verilog -noattr -noexpr -selected $out/lip_top.v
