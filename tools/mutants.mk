# Planted-bug runs: units whose own tests pass join this list
MUTANT_UNITS ?= common axi csr seq ingest out fft dce rcmc ct route phgen spmul
MUTANT_PARALLEL ?= 4

.PHONY: mutants lint-build
lint-build:
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module lip_top -f rtl/rd.f -GBUILD=0
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module lip_top -f rtl/cs.f -GBUILD=1

mutants:
	@if [ -z "$(MUTANT_UNITS)" ]; then echo "mutants: no unit has joined the table yet"; exit 1; fi
	python3 tools/mutants.py run $(MUTANT_UNITS) --parallel $(MUTANT_PARALLEL)
