# lip_ct CS build at the sizes of ct.sby, one pass type per task. S3 ends at
# cycle 24. S1 and S2 are bounded short of a whole pass to fit the CI budget.
[tasks]
pass_s1
pass_s2
pass_s3
cover

[options]
pass_s1: mode bmc
pass_s1: depth 36
pass_s2: mode bmc
pass_s2: depth 36
pass_s3: mode bmc
pass_s3: depth 26
cover: mode cover
cover: depth 60

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
pass_s1: read_slang -D SYNTHESIS --top ct_cs_formal -G PASS=8 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_cs_formal.sv
pass_s2: read_slang -D SYNTHESIS --top ct_cs_formal -G PASS=9 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_cs_formal.sv
pass_s3: read_slang -D SYNTHESIS --top ct_cs_formal -G PASS=10 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_cs_formal.sv
cover: read_slang -D SYNTHESIS --top ct_cs_formal -G PASS=0 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_cs_formal.sv
prep -top ct_cs_formal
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
ct_cs_formal.sv
