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

# In a whole run the rows of one unit run one after another, so that each
# finds the elaboration and the objects of the one before it. The units
# still run in parallel. A row asked for alone runs alone.
mutant_chain = $(foreach n,$(wordlist 2,$(words $(1)),$(shell seq $(words $(1)))), \
	$(eval $(MUTANT_DIR)/$(word $(n),$(1)).verdict: | $(MUTANT_DIR)/$(word $(shell expr $(n) - 1),$(1)).verdict))
ifneq ($(filter mutants ci ci-checks,$(MAKECMDGOALS)),)
$(foreach unit,$(MUTANT_UNITS),$(call mutant_chain,$(shell python3 tools/mutants.py list $(unit))))
endif

$(MUTANT_IDS:%=mutant-%): mutant-%: $(MUTANT_DIR)/%.verdict
	@cat $<

$(MUTANT_DIR)/%.verdict: dv/mutants/mutants.tsv tools/mutants.py \
		$(filter-out $(SIM_STAMP),$(UNIT_DEPS)) $(wildcard dv/unit/*/*)
	+python3 tools/mutants.py apply $* --dir $(MUTANT_DIR) --jobs $(JOBS)
