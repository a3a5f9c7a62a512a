# Lippe-IFP build and test entry points
SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O3 -CFLAGS -O2 -j $(JOBS)
SIM_ARGS := +verilator+rand+reset+2

# Planted-bug runs end a unit test at its first failed check
STOP_ON_FAIL ?= 0
ifeq ($(STOP_ON_FAIL),1)
SIM_ARGS += +stop_on_fail
endif

# Coverage builds write one data file per simulation into COV_DIR. The name
# comes from mktemp in backquotes, because a dollar sign would be expanded
# once more in the rules that eval makes.
COVERAGE ?= 0
COV_DIR ?= $(BUILD_DIR)/coverage
VFLAGS_PLAIN := $(VFLAGS_SIM)
ifeq ($(COVERAGE),1)
VFLAGS_SIM += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+`mktemp -u --suffix=.dat $(COV_DIR)/sim-XXXXXXXXXX`
$(shell mkdir -p $(COV_DIR))
endif

# Unit tests run for seconds, so their C++ is built for compile time
UNIT_OPT ?= -O0
VFLAGS_UNIT = $(VFLAGS_SIM) -CFLAGS $(UNIT_OPT)

# Every simulation binary depends on this stamp, which is rewritten when the
# build flags change. A COVERAGE=1 run then rebuilds instead of reusing plain
# binaries, and the other way round.
SIM_STAMP := $(BUILD_DIR)/sim-flags
SIM_KEY := $(subst -j $(JOBS),,$(VFLAGS_SIM)) $(UNIT_OPT)
$(shell mkdir -p $(BUILD_DIR) && { echo '$(SIM_KEY)' | cmp -s - $(SIM_STAMP) || echo '$(SIM_KEY)' > $(SIM_STAMP); })

# Sources that every simulation binary is rebuilt from
UNIT_DEPS := $(SIM_STAMP) $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f rtl/*/*/*.sv rtl/*/*/*.f \
	dv/model/*.c dv/model/*.h sw/*.h)

UNIT_TESTS :=
UNIT_BINS :=
CI_TARGETS :=

.PHONY: all ci lint lint-rd lint-cs test elab elab-rd elab-cs mutants synth pnr model clean
all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/model/unit.mk
-include dv/top/top.mk
-include dv/coverage/coverage.mk
-include syn/syn.mk
-include tools/mutants.mk

lint: lint-rd lint-cs

lint-rd:
	$(VERILATOR) --lint-only -Wall --top-module lip_top -f rtl/rd.f -GBUILD=0 syn/lint_waivers.vlt
	slang --top lip_top -f rtl/rd.f -G BUILD=0 --quiet

lint-cs:
	$(VERILATOR) --lint-only -Wall --top-module lip_top -f rtl/cs.f -GBUILD=1 syn/lint_waivers.vlt
	slang --top lip_top -f rtl/cs.f -G BUILD=1 --quiet

elab: elab-rd elab-cs

elab-rd elab-cs: elab-%:
	bash syn/elab.sh $*

# Tests listed in the README's known issues run but do not fail the suite
KNOWN_FAILING := test-top-job_end test-top-cs_job_end

test: $(UNIT_TESTS) $(filter-out $(KNOWN_FAILING),$(TOP_TESTS)) known-failing

# One sub-make per known-failing test, so they run in parallel as well
.PHONY: known-failing
known-failing: $(addprefix known-,$(KNOWN_FAILING))

known-%: $(filter-out $(KNOWN_FAILING),$(TOP_TESTS))
	@if $(MAKE) --no-print-directory $*; then \
	  echo "$*: listed as a known issue but passes"; \
	else \
	  echo "$*: fails, listed as a known issue"; \
	fi

# Everything CI checks. Make starts jobs in the order it meets them, but a
# job whose prerequisites finish later joins the end of the queue, so the
# testbenches are built by a make of their own first. The long top-level
# runs then start ahead of the rest. The suite runs with COVERAGE=1 (see
# dv/coverage/coverage.mk), so its one run also gives the coverage report,
# which is made last from this run's data only.
.PHONY: ci-checks
ci:
	@status=0; \
	rm -f $(COV_DIR)/sim-*.dat; \
	$(MAKE) --no-print-directory COVERAGE=1 tb tb-cs lint || status=1; \
	$(MAKE) --no-print-directory COVERAGE=1 ci-checks || status=1; \
	$(MAKE) --no-print-directory COVERAGE=1 coverage-report || status=1; \
	exit $$status

ci-checks: $(TOP_LONG_TESTS) test elab mutants $(CI_TARGETS)

clean:
	rm -rf $(BUILD_DIR)
