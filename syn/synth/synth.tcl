# Synthesis of the whole block to ASAP7 cells, RAM macros as black boxes
yosys -import

set root $::env(ROOT)
set out $::env(SYNTH_DIR)
set top $::env(SYNTH_TOP)
set libs $::env(SYNTH_LIBS)

# File lists, checkers and binds left out
proc read_flist {root path} {
  set files {}
  set handle [open $root/$path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match //* $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      set files [concat $files [read_flist $root [string trim [string range $line 3 end]]]]
    } elseif {![string match *_chk.sv $line] && ![string match *_bind.sv $line]} {
      lappend files $root/$line
    }
  }
  close $handle
  return $files
}

set sources {}
foreach flist $::env(SYNTH_FLISTS) {
  set sources [concat $sources [read_flist $root $flist]]
}
foreach extra $::env(SYNTH_EXTRA) {
  lappend sources $root/$extra
}

foreach lib [concat $libs $::env(SYNTH_MACRO_LIBS)] {
  read_liberty -lib $lib
}

set params {}
foreach {name value} $::env(SYNTH_PARAMS) {
  lappend params -G $name=$value
}
read_slang -D LIP_ASAP7 -D SYNTHESIS --ignore-assertions --top $top {*}$params {*}$sources
setattr -unset init
hierarchy -check -top $top

# Generic synthesis, then mapping
synth -top $top -noabc
chformal -remove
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
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set script "+strash;&get,-n;&fraig,-x;&put;dc2;strash;&get,-n;&dch,-f;&nf,{D};&put;"
append script "buffer,-c;topo;stime,-c;upsize,-c;dnsize,-c"
abc -D $::env(SYNTH_PERIOD) -constr $out/abc.constr -script $script {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Netlist for timing
flatten
splitnets
opt_clean -purge
tee -o $out/stat.txt stat {*}$liberty_args
check -assert -mapped
write_verilog -noattr -noexpr $out/$top.v
