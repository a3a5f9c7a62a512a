rtl/dce/lip_dce_pair.sv
rtl/dce/lip_dce.sv
