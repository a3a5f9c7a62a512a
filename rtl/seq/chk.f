rtl/seq/lip_seq_chk.sv
