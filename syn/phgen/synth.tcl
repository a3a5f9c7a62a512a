# Synthesis of lip_phgen or lip_spmul alone at reduced size
yosys -import

set root $::env(ROOT)
set out $::env(SYN_DIR)
set top $::env(SYN_TOP)
set libs $::env(SYN_LIBS)
set log2_n $::env(SYN_LOG2_N)

foreach lib [concat $libs [glob $::env(SYN_MACRO_LIBS)]] {
  read_liberty -lib $lib
}

# Checkers and binds are left out, and the RAM wrappers see the macros
set sources [list $root/rtl/lip_pkg.sv $root/rtl/tables/lip_sincos_pkg.sv \
  $root/rtl/if/lip_stream_if.sv $root/rtl/if/lip_phasor_if.sv $root/rtl/if/lip_shift_if.sv \
  $root/rtl/if/lip_pass_if.sv]
foreach list [concat rtl/common/files.f $::env(SYN_FLISTS)] {
  set f [open $root/$list]
  foreach line [split [read $f] "\n"] {
    if {$line ne "" && ![string match *_chk.sv $line] && ![string match *_bind.sv $line] &&
        ![string match */macro_models/* $line]} {
      lappend sources $root/$line
    }
  }
  close $f
}
lappend sources $root/$::env(SYN_WRAPPER)

read_slang -D LIP_ASAP7 -D SYNTHESIS --top $top -G LOG2_N=$log2_n {*}$sources

# Flop names follow their registers, so the timing report can be read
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
abc -D 3000 -script $root/syn/phgen/abc_fast.script -constr $out/abc.constr \
  {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o $out/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr $out/${top}.v
