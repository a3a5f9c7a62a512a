rtl/tables/lip_twiddle_pkg.sv
rtl/tables/lip_sincos_pkg.sv
