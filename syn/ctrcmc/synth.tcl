# Synthesis of lip_ct or lip_rcmc alone at reduced size
yosys -import

set root $::env(ROOT)
set out $::env(SYN_DIR)
set top $::env(SYN_TOP)
set libs $::env(SYN_LIBS)
set log2_n $::env(SYN_LOG2_N)

foreach lib [concat $libs [glob {*}$::env(SYN_MACRO_LIBS)]] {
  read_liberty -lib $lib
}

# Checkers and binds are left out, and the RAM wrappers see the macros
set sources [concat [list $root/rtl/lip_pkg.sv] [lsort [glob $root/rtl/if/*.sv]]]
foreach list [list rtl/common/files.f $::env(SYN_FLIST)] {
  set f [open $root/$list]
  foreach line [split [read $f] "\n"] {
    if {$line ne "" && ![string match *_chk.sv $line] && ![string match *_bind.sv $line] &&
        ![string match */macro_models/* $line]} {
      lappend sources $root/$line
    }
  }
  close $f
}
# A unit without a wrapper of its own here is read through its layout wrapper
set wrapper $root/syn/ctrcmc/${top}.sv
if {![file exists $wrapper]} {
  set wrapper $root/syn/pnr/wrap/${top}.sv
}
lappend sources $wrapper

# Only lip_ct has a build parameter
set build_args {}
if {[info exists ::env(SYN_BUILD)]} {
  lappend build_args -G BUILD=$::env(SYN_BUILD)
}
read_slang -D LIP_ASAP7 -D SYNTHESIS --top $top -G LOG2_N=$log2_n {*}$build_args {*}$sources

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
abc -D 3000 -script $root/syn/ctrcmc/abc_fast.script -constr $out/abc.constr \
  {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o $out/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr $out/${top}.v
