rtl/spmul/lip_spmul.sv
rtl/spmul/lip_spmul_chk.sv
