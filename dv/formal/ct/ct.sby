[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ct_formal lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
prep -top ct_formal
memory_map
zinit -all
opt -full
opt_dff -sat
opt_clean
stat

[files]
../../../rtl/lip_pkg.sv
../../../rtl/if/lip_stream_if.sv
../../../rtl/if/lip_rd_if.sv
../../../rtl/if/lip_wr_if.sv
../../../rtl/if/lip_pass_if.sv
../../../rtl/if/lip_raw_if.sv
../../../rtl/if/lip_evt_if.sv
../../../rtl/common/lip_ram_pkg.sv
../../../rtl/common/lip_ram_sp.sv
../../../rtl/common/lip_ram_1r1w.sv
../../../rtl/common/lip_fifo.sv
../../../rtl/common/lip_i2f.sv
../../../rtl/ct/lip_ct_rd.sv
../../../rtl/ct/lip_ct_emit.sv
../../../rtl/ct/lip_ct_wcb.sv
../../../rtl/ct/lip_ct_wr.sv
../../../rtl/ct/lip_ct.sv
ct_formal.sv
