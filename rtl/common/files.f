rtl/common/lip_ram_pkg.sv
rtl/common/lip_ram_sp_tile.sv
rtl/common/lip_ram_rf_tile.sv
rtl/common/lip_ram_sp.sv
rtl/common/lip_ram_1r1w.sv
rtl/common/lip_fifo.sv
rtl/common/lip_skid.sv
rtl/common/lip_delay.sv
rtl/common/lip_fp_add.sv
rtl/common/lip_fp_mul.sv
rtl/common/lip_cmul.sv
rtl/common/lip_cmul_real.sv
rtl/common/lip_i2f.sv
rtl/common/lip_handshake_chk.sv
rtl/common/lip_wr_chk.sv
rtl/common/lip_fifo_chk.sv
rtl/common/lip_skid_chk.sv
rtl/common/lip_fifo_bind.sv
rtl/common/lip_skid_bind.sv
