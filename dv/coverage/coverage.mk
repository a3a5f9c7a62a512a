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
# is very slow to optimize it. The slow code runs once, so it is compiled at
# -O0. gcc keeps the last -O it sees, and on a slow
# file's command line only the precompiled-header include comes after the
# -CFLAGS options, so the level goes there, in place of that include.
COV_OPT_SLOW ?= -O0
ifeq ($(COVERAGE),1)
VFLAGS_SIM += -MAKEFLAGS VK_PCH_I_SLOW=$(COV_OPT_SLOW)
endif

# Binaries built by file rules are remade when the instrumentation changes
COV_TOP_ALL ?= 0
COV_STAMP := $(BUILD_DIR)/coverage-$(COVERAGE)-$(COV_TOP_ALL).stamp
$(COV_STAMP): $(if $(filter 1,$(COVERAGE)),$(COV_POINTS))
	@mkdir -p $(BUILD_DIR)
	rm -f $(BUILD_DIR)/coverage-*.stamp
	touch $@
$(TB_BIN) $(TB_CS_BIN) $(DCE_BUILD)/Vtb_dce $(DCE_BUILD)/Vtb_dce_cs $(FFT_BUILD)/Vtb_fft $(RCMC_BUILD)/Vtb_rcmc: $(COV_STAMP)

# The instrumented top-level testbench simulates about four times slower than
# the plain one, which the 2,048 x 2,048 runs cannot afford in CI. So with
# COVERAGE=1 the top-level testbenches stay plain (their flags are chosen in
# dv/top/top.mk), and the tests named in
# COV_TOP_TESTS (name:seed, as in top.mk) run on an instrumented RD testbench
# in place of their plain run. COV_TOP_ALL=1 instruments every top-level test.
COV_TOP_TESTS ?= abort_reads:24
COV_TB_BUILD := $(BUILD_DIR)/tb-cov
COV_TB_BIN := $(COV_TB_BUILD)/Vtb_top

# Its one test is short, so its per-cycle code is compiled at COV_TB_OPT,
# which takes a fraction of the -O2 compile time of this large build.
# Without -CFLAGS -O2 the slow code gets its level from OPT_SLOW, so this
# build keeps the precompiled header that VK_PCH_I_SLOW would drop. Each of
# its 70 slow files would otherwise parse the headers again, for about 3 s.
COV_TB_OPT ?= -O1
COV_TB_VFLAGS = $(subst -MAKEFLAGS VK_PCH_I_SLOW=$(COV_OPT_SLOW),,$(subst -CFLAGS -O2,,$(VFLAGS_SIM))) \
	$(TB_OUTPUT_GROUPS) -MAKEFLAGS OPT_FAST=$(COV_TB_OPT) -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=$(COV_OPT_SLOW)

ifeq ($(COVERAGE)$(COV_TOP_ALL),10)
COV_TB_STAMP := $(BUILD_DIR)/tb-cov-flags
COV_TB_KEY := $(subst -j $(JOBS),,$(COV_TB_VFLAGS))
$(shell mkdir -p $(BUILD_DIR) && { echo '$(COV_TB_KEY)' | cmp -s - $(COV_TB_STAMP) || echo '$(COV_TB_KEY)' > $(COV_TB_STAMP); })

$(COV_TB_BIN): $(TB_DEPS) $(COV_STAMP) $(COV_TB_STAMP)
	@mkdir -p $(COV_TB_BUILD)
	@rm -f $@
	$(VERILATOR) $(COV_TB_VFLAGS) --timescale 1ns/1ps --top-module tb_top -GBuild=0 -Mdir $(COV_TB_BUILD)/obj -o $(COV_TB_BIN) \
		-Idv/top -f rtl/rd.f $(TB_SV) $(TB_LIB) -LDFLAGS -lm

tb: $(COV_TB_BIN)

# name, seed
define COV_TB_TEST
.PHONY: test-top-cov-$(1)
TOP_TESTS := $$(filter-out test-top-$(1),$$(TOP_TESTS)) test-top-cov-$(1)
test-top-cov-$(1): $(COV_TB_BIN)
	cd $(COV_TB_BUILD) && set -o pipefail && $(call tb_time,test-top-cov-$(1)) \
		$(COV_TB_BIN) $(SIM_ARGS) +verilator+seed+$(2) +test=$(1) +seed=$(2) | tee $(1).log
	@grep -q "^$(1): [1-9][0-9]* passed, 0 failed" $(COV_TB_BUILD)/$(1).log \
		|| { echo "test-top-cov-$(1): no passing summary line"; exit 1; }
endef

$(foreach test,$(COV_TOP_TESTS),$(eval $(call COV_TB_TEST,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
endif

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
