# lip_seq, eight slots, both channels, N = 256 only
[tasks]
rd
cs
rd_bmc

[options]
rd: mode prove
cs: mode prove
rd_bmc: mode bmc
rd_bmc: depth 16

[engines]
rd: abc pdr
cs: abc pdr
rd_bmc: abc bmc3

[script]
rd: read_slang -D SYNTHESIS --top seq_formal lip_pkg.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq.sv seq_formal.sv
rd_bmc: read_slang -D SYNTHESIS --top seq_formal lip_pkg.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq.sv seq_formal.sv
cs: read_slang -D SYNTHESIS --top seq_formal -G BUILD=1 lip_pkg.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq.sv seq_formal.sv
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
