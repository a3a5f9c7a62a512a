# Coverage report over every data file that COVERAGE=1 simulations left in COV_DIR
VERILATOR_COVERAGE ?= verilator_coverage
COV_MINIMUM ?= 90
COV_POINTS := $(sort $(wildcard dv/coverage/*_cov.sv))
COV_MERGED := $(COV_DIR)/merged.dat
COV_SOURCE := $(COV_DIR)/by_source.dat
COV_INFO := $(COV_DIR)/by_source.info

# The cover modules bind themselves into the units, so every instrumented
# build takes them. A bind whose target is not in a build is ignored.
ifeq ($(COVERAGE),1)
VFLAGS_SIM += $(COV_POINTS)
endif

# Verilator puts the whole coverage table of a build into one function of
# the slow code, about 33,000 inserts for the top-level testbench, and gcc
# takes longer than the simulations to optimize it. The slow code runs once,
# so it is compiled at -O0. gcc keeps the last -O it sees, and on a slow
# file's command line only the precompiled-header include comes after the
# -CFLAGS options, so the level goes there, in place of that include.
COV_OPT_SLOW ?= -O0
ifeq ($(COVERAGE),1)
VFLAGS_SIM += -MAKEFLAGS VK_PCH_I_SLOW=$(COV_OPT_SLOW)
endif

# Binaries built by file rules are remade when the instrumentation changes
COV_STAMP := $(BUILD_DIR)/coverage-$(COVERAGE).stamp
$(COV_STAMP): $(if $(filter 1,$(COVERAGE)),$(COV_POINTS))
	@mkdir -p $(BUILD_DIR)
	rm -f $(BUILD_DIR)/coverage-*.stamp
	touch $@
$(TB_BIN) $(TB_CS_BIN) $(DCE_BUILD)/Vtb_dce $(DCE_BUILD)/Vtb_dce_cs $(FFT_BUILD)/Vtb_fft $(RCMC_BUILD)/Vtb_rcmc: $(COV_STAMP)

# make coverage runs the suite first when COVERAGE=1. The report alone is
# coverage-report, which CI runs after its own instrumented suite.
.PHONY: coverage coverage-report
coverage: $(if $(filter 1,$(COVERAGE)),test)
coverage coverage-report:
	@ls $(COV_DIR)/sim-*.dat > /dev/null 2>&1 || { echo "coverage: no data in $(COV_DIR)"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) $(COV_DIR)/sim-*.dat
	python3 dv/coverage/cov_report.py by-source $(COV_MERGED) $(COV_SOURCE)
	$(VERILATOR_COVERAGE) --write-info $(COV_INFO) $(COV_SOURCE)
	python3 dv/coverage/cov_report.py --info $(COV_INFO) --data $(COV_MERGED) \
		--exclusions dv/coverage/exclusions.tsv --holes $(COV_DIR)/holes.txt \
		--minimum $(COV_MINIMUM) $(COV_POINTS)
