# Elaboration of the whole block with its hierarchy kept. Each unit under
# lip_top gets a plain module name, unit_<instance>, so that the unit can be
# synthesized on its own and linked again by name.
yosys -import

set root $::env(ROOT)
set out $::env(SYNTH_DIR)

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
    } elseif {![string match *_chk.sv $line] && ![string match *_bind.sv $line] &&
              ![string match */macro_models/* $line]} {
      lappend files $root/$line
    }
  }
  close $handle
  return $files
}

foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty -lib $lib
}

set params {}
foreach {name value} $::env(SYNTH_PARAMS) {
  lappend params -G $name=$value
}
read_slang -D LIP_ASAP7 -D SYNTHESIS --ignore-assertions --keep-hierarchy --top lip_top \
  {*}$params {*}[read_flist $root $::env(SYNTH_FLIST)]
setattr -unset init
hierarchy -check -top lip_top

# Units of the top level
# (a unit inside a build's generate branch is named g_<build>.u_<unit>)
tee -q -o $out/top_cells.txt dump lip_top/u_* lip_top/g_*.u_*
set handle [open $out/top_cells.txt]
set units [open $out/units.txt w]
set cells [open $out/cells.txt w]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^\s*cell \\(\S+) \\((?:g_[a-z]+\.)?u_(\S+))$} $line -> type cell instance]} {
    yosys rename $type unit_$instance
    chtype -set unit_$instance lip_top/$cell
    puts $units $instance
    puts $cells "$instance $cell"
  }
}
close $handle
close $units
close $cells

write_rtlil $out/design.il
