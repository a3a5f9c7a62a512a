# M15 widens the lane loop of lip_out_wr to a third lane. Its queues take
# out-of-range selects of two-lane vectors, so slang is told to accept them,
# and the extra lane drives nothing.

[options]

[gold]
read_slang --top lip_out_wr_flat rtl/lip_pkg.sv rtl/if/lip_wr_if.sv rtl/common/lip_ram_pkg.sv rtl/common/lip_ram_sp_tile.sv rtl/common/lip_ram_rf_tile.sv rtl/common/lip_ram_sp.sv rtl/common/lip_ram_1r1w.sv rtl/common/lip_fifo.sv rtl/out/lip_out_wr.sv dv/mutants/eqy/M15/lip_out_wr_flat.sv
prep -top lip_out_wr_flat

[gate]
read_slang -Wno-index-oob --top lip_out_wr_flat rtl/lip_pkg.sv rtl/if/lip_wr_if.sv rtl/common/lip_ram_pkg.sv rtl/common/lip_ram_sp_tile.sv rtl/common/lip_ram_rf_tile.sv rtl/common/lip_ram_sp.sv rtl/common/lip_ram_1r1w.sv rtl/common/lip_fifo.sv gate/rtl/out/lip_out_wr.sv dv/mutants/eqy/M15/lip_out_wr_flat.sv
prep -top lip_out_wr_flat

# Matched nets grouped, proved with sby only. The sat strategy passed a
# gate with an inverted flop input on this tool version.
[collect *]
group *

[strategy sby]
use sby
depth 5
