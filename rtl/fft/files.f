rtl/fft/lip_fft_pkg.sv
rtl/fft/lip_fft_rdbuf.sv
rtl/fft/lip_fft_delay.sv
rtl/fft/lip_fft_twiddle.sv
rtl/fft/lip_fft_stage.sv
rtl/fft/lip_fft_reorder.sv
rtl/fft/lip_fft.sv
rtl/fft/lip_fft_chk.sv
rtl/fft/lip_fft_rdbuf_chk.sv
rtl/fft/lip_fft_reorder_chk.sv
rtl/fft/lip_fft_bind.sv
