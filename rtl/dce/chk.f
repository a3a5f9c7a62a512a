rtl/dce/lip_dce_chk.sv
