# M48 drives the line RAM read enable in the CS branch of lip_dce, where no
# line RAM is built, so the enable has no load. The memories are mapped to
# named flops so that every state word is a matched net.

[options]

[gold]
read_slang --top lip_dce_flat rtl/lip_pkg.sv rtl/if/lip_pass_if.sv rtl/if/lip_raw_if.sv rtl/if/lip_wr_if.sv rtl/common/lip_ram_pkg.sv rtl/common/lip_ram_sp_tile.sv rtl/common/lip_ram_rf_tile.sv rtl/common/lip_ram_sp.sv rtl/common/lip_ram_1r1w.sv rtl/common/lip_fifo.sv rtl/common/lip_skid.sv rtl/dce/lip_dce_pair.sv rtl/dce/lip_dce.sv dv/mutants/eqy/M48/lip_dce_flat.sv
prep -top lip_dce_flat
memory_map
opt_clean

[gate]
read_slang --top lip_dce_flat rtl/lip_pkg.sv rtl/if/lip_pass_if.sv rtl/if/lip_raw_if.sv rtl/if/lip_wr_if.sv rtl/common/lip_ram_pkg.sv rtl/common/lip_ram_sp_tile.sv rtl/common/lip_ram_rf_tile.sv rtl/common/lip_ram_sp.sv rtl/common/lip_ram_1r1w.sv rtl/common/lip_fifo.sv rtl/common/lip_skid.sv rtl/dce/lip_dce_pair.sv gate/rtl/dce/lip_dce.sv dv/mutants/eqy/M48/lip_dce_flat.sv
prep -top lip_dce_flat
memory_map
opt_clean

# The enable itself differs, so it is left out of the matched nets. Every
# output and every other net is still compared.
[match lip_dce_flat]
gold-nomatch u_dce.line_re
gate-nomatch u_dce.line_re

# One partition per matched net, each cut at the other matched nets. With
# every net in one group, as for M15, the induction step had not finished
# after 25 minutes, because the gold and gate multipliers then read separate
# state.
[collect *]
group * \1

[strategy sby]
use sby
depth 5
