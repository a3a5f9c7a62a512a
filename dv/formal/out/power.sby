# lip_out_power at LOG2_N = 4, launches spaced as lip_out spaces them, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 60
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top power_formal lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_fp_add.sv lip_fp_mul.sv lip_delay.sv lip_out_valid_delay.sv lip_out_u16.sv lip_out_power_lane.sv lip_out_power_range.sv lip_out_power.sv lip_out_power_line_chk.sv power_formal.sv
prep -top power_formal
memory_map
zinit -all
opt -full
opt_clean
stat

[files]
../../../rtl/lip_pkg.sv
../../../rtl/common/lip_ram_pkg.sv
../../../rtl/common/lip_ram_1r1w.sv
../../../rtl/common/lip_fp_add.sv
../../../rtl/common/lip_fp_mul.sv
../../../rtl/common/lip_delay.sv
../../../rtl/out/lip_out_valid_delay.sv
../../../rtl/out/lip_out_u16.sv
../../../rtl/out/lip_out_power_lane.sv
../../../rtl/out/lip_out_power_range.sv
../../../rtl/out/lip_out_power.sv
../../../rtl/out/lip_out_power_line_chk.sv
power_formal.sv
