# lip_seq RD build, eight slots, both channels, N = 256, slot RAM contents free
[tasks]
queue
records
interlock

[options]
queue: mode bmc
queue: depth 16
records: mode prove
records: depth 10
interlock: mode prove

[engines]
queue: abc bmc3
records: smtbmc yices
interlock: abc pdr

[script]
queue: read_slang -D SYNTHESIS -D SEQ_CHECKS=0 --top seq_formal lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq_slots.sv lip_seq.sv lip_seq_program_chk.sv lip_seq_gap_chk.sv seq_formal.sv
records: read_slang -D SYNTHESIS -D SEQ_CHECKS=1 --top seq_formal lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq_slots.sv lip_seq.sv lip_seq_program_chk.sv lip_seq_gap_chk.sv seq_formal.sv
interlock: read_slang -D SYNTHESIS -D SEQ_CHECKS=2 --top seq_formal lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_job_if.sv lip_pass_if.sv lip_evt_if.sv lip_ingest_if.sv lip_seq_rec.sv lip_seq_slots.sv lip_seq.sv lip_seq_program_chk.sv lip_seq_gap_chk.sv seq_formal.sv
prep -top seq_formal
cutpoint seq_formal/dut.u_slots.u_ram.g_flops.mem
memory_map
opt -fast

[files]
../../../rtl/lip_pkg.sv
../../../rtl/common/lip_ram_pkg.sv
../../../rtl/common/lip_ram_1r1w.sv
../../../rtl/if/lip_job_if.sv
../../../rtl/if/lip_pass_if.sv
../../../rtl/if/lip_evt_if.sv
../../../rtl/if/lip_ingest_if.sv
../../../rtl/seq/lip_seq_rec.sv
../../../rtl/seq/lip_seq_slots.sv
../../../rtl/seq/lip_seq.sv
../../../rtl/seq/lip_seq_program_chk.sv
../../../rtl/seq/lip_seq_gap_chk.sv
seq_formal.sv
