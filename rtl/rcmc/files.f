rtl/tables/lip_interp_pkg.sv
rtl/rcmc/lip_rcmc_shift.sv
rtl/rcmc/lip_rcmc_mul.sv
rtl/rcmc/lip_rcmc_sum.sv
rtl/rcmc/lip_rcmc_fir.sv
rtl/rcmc/lip_rcmc.sv
