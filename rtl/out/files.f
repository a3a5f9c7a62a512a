rtl/out/lip_out_valid_delay.sv
rtl/out/lip_out_u16.sv
rtl/out/lip_out_power_lane.sv
rtl/out/lip_out_power_range.sv
rtl/out/lip_out_power.sv
rtl/out/lip_out_pack.sv
rtl/out/lip_out_wr.sv
rtl/out/lip_out.sv
rtl/out/lip_out_chk.sv
rtl/out/lip_out_wr_chk.sv
rtl/out/lip_out_power_line_chk.sv
rtl/out/lip_out_power_chk.sv
