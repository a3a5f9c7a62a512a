# OpenROAD flow configuration, one unit per run (PNR_UNIT)
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= csr

export PLATFORM = asap7

# A unit may reuse the wrapper of another with other parameters
PNR_WRAP_ingest_cs_chan = ingest_chan
PNR_WRAP_ct_cs = ct
PNR_WRAP_dce_cs = dce
PNR_WRAP_seq_cs = seq
PNR_WRAP_csr_cs = csr
PNR_WRAP_route_cs = route
PNR_WRAP_phgen_cs_tiles_high = phgen_cs_tiles
PNR_WRAPPER := $(or $(PNR_WRAP_$(PNR_UNIT)),$(PNR_UNIT))
export DESIGN_NAME = lip_$(PNR_WRAPPER)_pnr
export DESIGN_NICKNAME = lip_$(PNR_UNIT)

# A part of a unit (fft_stage, rcmc_mul, phgen_geo, out_power and so on) is
# read from the file list of its unit
PNR_GROUP := $(firstword $(subst _, ,$(PNR_WRAPPER)))

# Sources
# The guard on $(1) is needed because the flow expands every variable once.
pnr_flist = $(if $(1),$(foreach entry,$(shell sed -e 's/^-f /-f:/' $(PNR_ROOT)/$(1)),$(if $(filter -f:%,$(entry)),$(call pnr_flist,$(patsubst -f:%,%,$(entry))),$(entry))))
PNR_SOURCES := rtl/lip_pkg.sv $(call pnr_flist,rtl/tables/files.f) \
	$(patsubst $(PNR_ROOT)/%,%,$(sort $(wildcard $(PNR_ROOT)/rtl/if/*.sv))) \
	$(call pnr_flist,rtl/common/files.f) $(call pnr_flist,rtl/$(PNR_GROUP)/files.f) \
	syn/pnr/wrap/lip_$(PNR_WRAPPER)_pnr.sv
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(filter-out %_chk.sv %_bind.sv,$(PNR_SOURCES)))
export VERILOG_DEFINES = -D LIP_ASAP7
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraint.sdc

# Reduced sizes for the datapath units
PNR_LOG2_N_csr = 14
PNR_LOG2_N_seq = 14
PNR_LOG2_N_axi = 14
PNR_LOG2_N_route = 14
PNR_LOG2_N_csr_cs = 14
PNR_LOG2_N_seq_cs = 14
PNR_LOG2_N ?= $(or $(PNR_LOG2_N_$(PNR_UNIT)),10)

# Parts without a size parameter
PNR_UNSIZED = axi route route_cs rcmc_lane rcmc_mul rcmc_sum phgen_geo phgen_cs_geo phgen_cs_seed \
	phgen_cs_tiles phgen_cs_tiles_high phgen_cs_reduce spmul_lane spmul_rd_lane out_power_lane \
	phgen_sincos phgen_cs_lane out_pack out_wr

# The FFT stage is the largest one with a twiddle multiply at that size
PNR_PARAMS_fft_stage = M $(shell echo $$(($(PNR_LOG2_N) - 2)))

# The CS build of a unit with a BUILD parameter (the _cs parts) is laid out
# from its RD wrapper
PNR_PARAMS_ingest_cs_chan = BUILD 1
PNR_PARAMS_ct_cs = BUILD 1
PNR_PARAMS_dce_cs = BUILD 1
PNR_PARAMS_seq_cs = BUILD 1
PNR_PARAMS_csr_cs = BUILD 1
PNR_PARAMS_route_cs = BUILD 1

# The tile products of the CS wide multiplier, slices 0 to 2 and 3 to 9 of
# its operand b, as lip_phgen_cs_mul splits them
PNR_PARAMS_phgen_cs_tiles = B_FIRST 0 B_SLICES 3
PNR_PARAMS_phgen_cs_tiles_high = B_FIRST 3 B_SLICES 7

# Four of the eight tap multipliers, about 35,000 cells. The other four are
# the same instances.
PNR_PARAMS_rcmc_mul = TAPS 4
PNR_TOP_PARAMS = $(if $(filter $(PNR_UNSIZED),$(PNR_UNIT)),,LOG2_N $(PNR_LOG2_N)) $(PNR_PARAMS_$(PNR_UNIT))
ifneq ($(strip $(PNR_TOP_PARAMS)),)
export VERILOG_TOP_PARAMS = $(PNR_TOP_PARAMS)
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The flow counts the twiddle tables of lip_fft_stage (two 256 x 32-bit
# constant tables at LOG2_N 10) as memories. They map to logic, and every RAM
# over 4,096 bits is a macro behind lip_ram_sp or lip_ram_1r1w.
PNR_MEMORY_BITS_fft = 8192
PNR_MEMORY_BITS_fft_stage = 8192

# The same holds for the two constant tables of lip_phgen_sincos (1,024 x 41
# bits each as inferred)
PNR_MEMORY_BITS_phgen_sincos = 65536
PNR_MEMORY_BITS_phgen_cs_lane = 65536

export SYNTH_MEMORY_MAX_BITS = $(or $(PNR_MEMORY_BITS_$(PNR_UNIT)),4096)

# RAM macros, black boxes in synthesis
PNR_MACROS := $(notdir $(basename $(wildcard $(PNR_ROOT)/rtl/common/macro_models/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners, setup at WC and both checks at WC and BC
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
PNR_UTIL_csr = 20
PNR_UTIL_csr_cs = 20
PNR_UTIL_axi = 35
# lip_route has about 3,400 ports for 1,400 cells, so its die is sized by
# the pin perimeter, not by the cells
PNR_UTIL_route = 2
PNR_UTIL_route_cs = 2
# The carry-save reduction of the CS wide multiply takes 3,151 pins for
# 10,600 cells, which need a 303 um perimeter against 263 um at 45 %
PNR_UTIL_phgen_cs_reduce = 30
# The 24 register-file macros of the lip_out writer left a supply channel
# too narrow to repair at 45 %
PNR_UTIL_out_wr = 30
export CORE_UTILIZATION ?= $(or $(PNR_UTIL_$(PNR_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair aims 20 ps above zero, because it runs on the global-route
# parasitics. Detailed routing moved the fast-corner hold slack of
# lip_route's ct_wr_valid output by a few picoseconds, to -1.6 ps, after a
# repair to 0.
export HOLD_SLACK_MARGIN = 20
