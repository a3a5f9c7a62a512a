rtl/phgen/lip_phgen_cs_pkg.sv
rtl/phgen/lip_phgen_compress.sv
rtl/phgen/lip_phgen_mul.sv
rtl/phgen/lip_phgen_round.sv
rtl/phgen/lip_phgen_sincos.sv
rtl/phgen/lip_phgen_geo.sv
rtl/phgen/lip_phgen_shift.sv
rtl/phgen/lip_phgen_cs_tiles.sv
rtl/phgen/lip_phgen_cs_reduce.sv
rtl/phgen/lip_phgen_cs_mul.sv
rtl/phgen/lip_phgen_cs_seed.sv
rtl/phgen/lip_phgen_cs_geo.sv
rtl/phgen/lip_phgen_cs_lane.sv
rtl/phgen/lip_phgen_cs.sv
rtl/phgen/lip_phgen.sv
rtl/phgen/lip_phgen_chk.sv
rtl/phgen/lip_phgen_shift_chk.sv
rtl/phgen/lip_phgen_cs_lane_chk.sv
rtl/phgen/lip_phgen_cs_chk.sv
rtl/phgen/lip_phgen_geo_chk.sv
