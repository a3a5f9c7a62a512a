# Planted-bug runs: units whose own tests pass join this list
MUTANT_UNITS ?= common axi csr seq ingest out fft dce rcmc ct route phgen spmul
MUTANT_DIR := $(BUILD_DIR)/mutants
MUTANT_IDS := $(shell python3 tools/mutants.py list $(MUTANT_UNITS))
MUTANT_VERDICTS := $(MUTANT_IDS:%=$(MUTANT_DIR)/%.verdict)

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))

# One target per row, so make -j runs the rows next to everything else. The
# row's own builds join the same jobserver, hence the + on the recipe.
mutants: $(MUTANT_VERDICTS)
	@if [ -z "$(MUTANT_IDS)" ]; then echo "mutants: no unit has joined the table yet"; exit 1; fi
	python3 tools/mutants.py report $(MUTANT_UNITS) --dir $(MUTANT_DIR)

$(MUTANT_IDS:%=mutant-%): mutant-%: $(MUTANT_DIR)/%.verdict
	@cat $<

$(MUTANT_DIR)/%.verdict: dv/mutants/mutants.tsv tools/mutants.py \
		$(filter-out $(SIM_STAMP),$(UNIT_DEPS)) $(wildcard dv/unit/*/*)
	+python3 tools/mutants.py apply $* --dir $(MUTANT_DIR) --jobs $(JOBS)
