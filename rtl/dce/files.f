rtl/dce/lip_dce.sv
