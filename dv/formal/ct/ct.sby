# lip_ct RD build at N_r = 8, N_p = 4, chirp 4 (two work blocks), one pass
# type per task. The shortest whole passes end at cycle 59 (A), 30 (B, C)
# and 24 (D). Pass A is bounded short of that to fit the CI budget.
[tasks]
pass_a
pass_b
pass_c
pass_d
cover

[options]
pass_a: mode bmc
pass_a: depth 40
pass_b: mode bmc
pass_b: depth 32
pass_c: mode bmc
pass_c: depth 32
pass_d: mode bmc
pass_d: depth 26
cover: mode cover
cover: depth 32

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
pass_a: read_slang -D SYNTHESIS --top ct_formal -G PASS=2 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_b: read_slang -D SYNTHESIS --top ct_formal -G PASS=4 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_c: read_slang -D SYNTHESIS --top ct_formal -G PASS=5 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_d: read_slang -D SYNTHESIS --top ct_formal -G PASS=6 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
cover: read_slang -D SYNTHESIS --top ct_formal -G PASS=0 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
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
