rtl/seq/lip_seq_rec.sv
rtl/seq/lip_seq_slots.sv
rtl/seq/lip_seq.sv
