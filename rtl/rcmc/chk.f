rtl/rcmc/lip_rcmc_chk.sv
