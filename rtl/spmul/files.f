rtl/spmul/lip_spmul_lane.sv
rtl/spmul/lip_spmul_lane_chk.sv
rtl/spmul/lip_spmul_cs.sv
rtl/spmul/lip_spmul.sv
rtl/spmul/lip_spmul_chk.sv
