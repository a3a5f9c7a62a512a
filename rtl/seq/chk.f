rtl/seq/lip_seq_program_chk.sv
rtl/seq/lip_seq_gap_chk.sv
rtl/seq/lip_seq_chk.sv
