rtl/seq/lip_seq_rec.sv
rtl/seq/lip_seq.sv
