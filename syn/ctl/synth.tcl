# Synthesis of one control unit alone to ASAP7 cells
yosys -import

set root $::env(ROOT)
set out $::env(SYN_DIR)
set top $::env(SYN_TOP)
set libs $::env(SYN_LIBS)

foreach lib [concat $libs [glob $::env(SYN_MACRO_LIBS)]] {
  read_liberty -lib $lib
}

# Package, tables and interfaces, then the unit without checkers and binds
set sources [list $root/rtl/lip_pkg.sv]
foreach list [concat rtl/tables/files.f rtl/common/files.f $::env(SYN_FLISTS)] {
  set f [open $root/$list]
  foreach line [split [read $f] "\n"] {
    if {$line ne "" && ![string match *_chk.sv $line] && ![string match *_bind.sv $line] &&
        ![string match */macro_models/* $line]} {
      lappend sources $root/$line
    }
  }
  close $f
}
set sources [concat [lrange $sources 0 0] [lsort [glob $root/rtl/if/*.sv]] [lrange $sources 1 end]]
if {[file exists $root/syn/ctl/${top}.sv]} {
  lappend sources $root/syn/ctl/${top}.sv
}

# The CS build is selected for the units that have one
set build_param {}
if {[info exists ::env(SYN_BUILD)] && $::env(SYN_BUILD) ne "0"} {
  set build_param [list -G BUILD=$::env(SYN_BUILD)]
}

# Interface ports of the unit become flat ports of the netlist
read_slang -D LIP_ASAP7 -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports \
  --top $top -G LOG2_N=$::env(SYN_LOG2_N) {*}$build_param {*}$sources
setattr -unset init

synth -top $top -flatten
yosys rename -wire
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
dfflibmap {*}$liberty_args {*}$dont_use

# One mapping pass, then buffering of the large fanouts and sizing
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -D 3000 -script $root/syn/ctl/abc_fast.script -constr $out/abc.constr \
  {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets
opt_clean -purge
tee -o $out/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr $out/${top}.v
