# Equivalence proofs of planted bugs that no test can catch
EQY ?= eqy
EQY_IDS := M15 M48
EQY_BUILD := $(BUILD_DIR)/mutants/eqy

.PHONY: $(addprefix eqy-,$(EQY_IDS))

# The configs name rtl/ and dv/ relative to the run folder, and the faulty file under gate/
$(addprefix eqy-,$(EQY_IDS)): eqy-%:
	rm -rf $(EQY_BUILD)/$*
	mkdir -p $(EQY_BUILD)/$*
	python3 dv/mutants/eqy/apply.py $* $(EQY_BUILD)/$*/gate
	ln -s $(ROOT)/rtl $(ROOT)/dv $(EQY_BUILD)/$*/
	cd $(EQY_BUILD)/$* && $(EQY) -f -j $(JOBS) -d work dv/mutants/eqy/$*/$*.eqy >eqy.log 2>&1 || { tail -20 eqy.log; exit 1; }
	grep -q "Successfully proved designs equivalent" $(EQY_BUILD)/$*/work/logfile.txt || { tail -20 $(EQY_BUILD)/$*/eqy.log; exit 1; }
	@echo "eqy-$*: equivalent"
