rtl/route/lip_route.sv
rtl/route/lip_route_chk.sv
