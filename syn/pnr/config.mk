# OpenROAD flow configuration, one unit per run (PNR_UNIT)
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= csr

export PLATFORM = asap7
export DESIGN_NAME = lip_$(PNR_UNIT)_pnr
export DESIGN_NICKNAME = lip_$(PNR_UNIT)

# A part of a unit (fft_stage, rcmc_lane, phgen_geo, out_power) is read from
# the file list of its unit
PNR_GROUP := $(firstword $(subst _, ,$(PNR_UNIT)))

# Sources
# The guard on $(1) is needed because the flow expands every variable once.
pnr_flist = $(if $(1),$(foreach entry,$(shell sed -e 's/^-f /-f:/' $(PNR_ROOT)/$(1)),$(if $(filter -f:%,$(entry)),$(call pnr_flist,$(patsubst -f:%,%,$(entry))),$(entry))))
PNR_SOURCES := rtl/lip_pkg.sv $(call pnr_flist,rtl/tables/files.f) \
	$(patsubst $(PNR_ROOT)/%,%,$(sort $(wildcard $(PNR_ROOT)/rtl/if/*.sv))) \
	$(call pnr_flist,rtl/common/files.f) $(call pnr_flist,rtl/$(PNR_GROUP)/files.f) \
	syn/pnr/wrap/lip_$(PNR_UNIT)_pnr.sv
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(filter-out %_chk.sv %_bind.sv,$(PNR_SOURCES)))
export VERILOG_DEFINES = -D LIP_ASAP7
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraint.sdc

# Reduced sizes for the datapath units
PNR_LOG2_N_csr = 14
PNR_LOG2_N_seq = 14
PNR_LOG2_N_axi = 14
PNR_LOG2_N_route = 14
PNR_LOG2_N ?= $(or $(PNR_LOG2_N_$(PNR_UNIT)),10)

# The FFT stage is the largest one with a twiddle multiply at that size
PNR_PARAMS_fft_stage = M $(shell echo $$(($(PNR_LOG2_N) - 2)))
ifneq ($(filter-out axi route rcmc_lane phgen_geo,$(PNR_UNIT)),)
export VERILOG_TOP_PARAMS = LOG2_N $(PNR_LOG2_N) $(PNR_PARAMS_$(PNR_UNIT))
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
export SYNTH_MEMORY_MAX_BITS = $(or $(PNR_MEMORY_BITS_$(PNR_UNIT)),4096)

# RAM macros, black boxes in synthesis
PNR_MACROS := $(notdir $(basename $(wildcard $(PNR_ROOT)/rtl/common/macro_models/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Timing repair may insert hold buffers up to this share of the instances
export PNR_MAX_BUFFER_PERCENT ?= 60
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/repair_cap.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/repair_cap.tcl

# Corners, setup at WC and both checks at WC and BC
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
PNR_UTIL_csr = 20
PNR_UTIL_axi = 35
# lip_route has about 3,400 ports for 1,400 cells, so its die is sized by
# the pin perimeter, not by the cells
PNR_UTIL_route = 2
export CORE_UTILIZATION ?= $(or $(PNR_UTIL_$(PNR_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
