# lip_seq RD build, eight slots, both channels, N = 256
[tasks]
queue

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top seq_formal lip_pkg.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq.sv seq_formal.sv
prep -top seq_formal
memory_map
opt -fast

[files]
../../../rtl/lip_pkg.sv
../../../rtl/if/lip_job_if.sv
../../../rtl/if/lip_pass_if.sv
../../../rtl/if/lip_evt_if.sv
../../../rtl/if/lip_ingest_if.sv
../../../rtl/seq/lip_seq_rec.sv
../../../rtl/seq/lip_seq.sv
seq_formal.sv
