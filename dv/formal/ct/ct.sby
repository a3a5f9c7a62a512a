# lip_ct at N_r = 8, N_p = 4 and chirp 4, except S1 and S2 at N_r = 4 and
# chirp 2, one pass type per bounded task. Whole passes end by cycle 60 (A),
# 40 (S1, S2), 30 (B, C) and 24 (D, S3), and each depth reaches past that.
# pass_s1_wide keeps S1 at N_r = 8 for its two transposing groups, and
# cover_cs runs at the S1 and S2 size.
[tasks]
pass_a
pass_b
pass_c
pass_d
pass_s1
pass_s1_wide
pass_s2
pass_s3
idle_rd
idle_cs
cover_rd
cover_cs

[options]
pass_a: mode bmc
pass_a: depth 61
pass_b: mode bmc
pass_b: depth 32
pass_c: mode bmc
pass_c: depth 32
pass_d: mode bmc
pass_d: depth 26
pass_s1: mode bmc
pass_s1: depth 41
pass_s1_wide: mode bmc
pass_s1_wide: depth 36
pass_s2: mode bmc
pass_s2: depth 41
pass_s3: mode bmc
pass_s3: depth 26
idle_rd: mode prove
idle_rd: depth 12
idle_cs: mode prove
idle_cs: depth 12
cover_rd: mode cover
cover_rd: depth 64
cover_cs: mode cover
cover_cs: depth 44

[engines]
pass_a: abc bmc3
pass_b: abc bmc3
pass_c: abc bmc3
pass_d: abc bmc3
pass_s1: abc bmc3
pass_s1_wide: abc bmc3
pass_s2: abc bmc3
pass_s3: abc bmc3
idle_rd: smtbmc yices
idle_cs: smtbmc yices
cover_rd: smtbmc yices
cover_cs: smtbmc yices

[script]
pass_a: read_slang -D SYNTHESIS --top ct_formal -G BUILD=0 -G PASS=2 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_b: read_slang -D SYNTHESIS --top ct_formal -G BUILD=0 -G PASS=4 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_c: read_slang -D SYNTHESIS --top ct_formal -G BUILD=0 -G PASS=5 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_d: read_slang -D SYNTHESIS --top ct_formal -G BUILD=0 -G PASS=6 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_s1: read_slang -D SYNTHESIS --top ct_formal -G BUILD=1 -G PASS=8 -G LOG2_NR=2 -G CHIRP=2 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_s1_wide: read_slang -D SYNTHESIS --top ct_formal -G BUILD=1 -G PASS=8 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_s2: read_slang -D SYNTHESIS --top ct_formal -G BUILD=1 -G PASS=9 -G LOG2_NR=2 -G CHIRP=2 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
pass_s3: read_slang -D SYNTHESIS --top ct_formal -G BUILD=1 -G PASS=10 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
idle_rd: read_slang -D SYNTHESIS --top ct_formal -G BUILD=0 -G PASS=0 -G IDLE_PROOF=1 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
idle_cs: read_slang -D SYNTHESIS --top ct_formal -G BUILD=1 -G PASS=0 -G IDLE_PROOF=1 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
cover_rd: read_slang -D SYNTHESIS --top ct_formal -G BUILD=0 -G PASS=0 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
cover_cs: read_slang -D SYNTHESIS --top ct_formal -G BUILD=1 -G PASS=0 -G LOG2_NR=2 -G CHIRP=2 lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_formal.sv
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
