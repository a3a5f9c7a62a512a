rtl/axi/lip_axi_pkg.sv
rtl/axi/lip_axi_arb.sv
rtl/axi/lip_axi_wdata.sv
rtl/axi/lip_axi_resp.sv
rtl/axi/lip_axi.sv
rtl/axi/lip_axi_chk.sv
rtl/axi/lip_axi_bind.sv
