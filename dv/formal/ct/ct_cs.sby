# lip_ct CS build, passes S1 and S2, N_r = N_p = 8, N_c = 4, LOG2_N = 3.
# Bounded at 52 cycles, not a full proof, and no whole pass fits in the depth.
# The first S1 write is at cycle 34 and the first S2 write at cycle 47. Within
# the bound, writes stay in the pass's own buffer, no 32-byte unit is written
# twice in a pass or read while its write waits for B, and S2 reads only the
# aux buffer. bmc uses Bitwuzla because Yices takes over a minute per step
# before the first write. With the watched unit free, bmc has passed to 40
# cycles only. The full 52 cycles have not been run to completion.
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 52

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ct_cs_formal lip_pkg.sv lip_stream_if.sv lip_rd_if.sv lip_wr_if.sv lip_pass_if.sv lip_raw_if.sv lip_evt_if.sv lip_ram_pkg.sv lip_ram_sp.sv lip_ram_1r1w.sv lip_fifo.sv lip_i2f.sv lip_ct_rd.sv lip_ct_emit.sv lip_ct_wcb.sv lip_ct_wr.sv lip_ct.sv ct_cs_formal.sv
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
