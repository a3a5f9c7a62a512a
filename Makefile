# Lippe-IFP build and test entry points
SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O3 -CFLAGS -O2 -j $(JOBS)
SIM_ARGS := +verilator+rand+reset+2

# Coverage builds write one data file per simulation into COV_DIR
COVERAGE ?= 0
COV_DIR ?= $(BUILD_DIR)/coverage
ifeq ($(COVERAGE),1)
VFLAGS_SIM += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(COV_DIR)/sim-$$$$.dat
$(shell mkdir -p $(COV_DIR))
endif

UNIT_TESTS :=

.PHONY: all lint test elab mutants synth pnr model clean
all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/model/unit.mk
-include dv/top/top.mk
-include dv/coverage/coverage.mk
-include syn/syn.mk
-include tools/mutants.mk

lint:
	$(VERILATOR) --lint-only -Wall --top-module lip_top -f rtl/rd.f -GBUILD=0 syn/lint_waivers.vlt
	slang --top lip_top -f rtl/rd.f -G BUILD=0 --quiet
	$(VERILATOR) --lint-only -Wall --top-module lip_top -f rtl/cs.f -GBUILD=1 syn/lint_waivers.vlt
	slang --top lip_top -f rtl/cs.f -G BUILD=1 --quiet

elab:
	bash syn/elab.sh rd
	bash syn/elab.sh cs

# Tests listed in the README's known issues run but do not fail the suite
KNOWN_FAILING :=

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

clean:
	rm -rf $(BUILD_DIR)
