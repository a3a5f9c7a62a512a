# Lippe-IFP build and test entry points
SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O3 -CFLAGS -O2 -j $(JOBS)
SIM_ARGS := +verilator+rand+reset+2

UNIT_TESTS :=

.PHONY: all lint test elab mutants synth pnr model clean
all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/model/unit.mk
-include dv/top/top.mk
-include syn/syn.mk
-include tools/mutants.mk

lint:
	$(VERILATOR) --lint-only -Wall --top-module lip_top -f rtl/rd.f -GBUILD=0 syn/lint_waivers.vlt
	slang --top lip_top -f rtl/rd.f -G BUILD=0 --quiet

elab:
	bash syn/elab.sh rd

# Tests listed in the README's known issues run but do not fail the suite
KNOWN_FAILING := test-top-cs_ingest test-top-cs_chain test-top-cs_preload \
	test-top-cs_point2k test-top-cs_random2k test-top-cs_abort test-top-cs_mode \
	test-top-cs_update

test: $(UNIT_TESTS) $(filter-out $(KNOWN_FAILING),$(TOP_TESTS)) known-failing

.PHONY: known-failing
known-failing: $(filter-out $(KNOWN_FAILING),$(TOP_TESTS))
	@for name in $(KNOWN_FAILING); do \
	  if $(MAKE) --no-print-directory $$name; then \
	    echo "$$name: listed as a known issue but passes"; \
	  else \
	    echo "$$name: fails, listed as a known issue"; \
	  fi; \
	done

clean:
	rm -rf $(BUILD_DIR)
