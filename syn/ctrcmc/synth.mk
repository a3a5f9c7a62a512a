# Synthesis and setup timing of lip_ct and lip_rcmc, each alone, ASAP7 slow corner
CTRCMC_SYN_DIR := $(BUILD_DIR)/syn-ctrcmc
CTRCMC_SYN_LOG2_N ?= 10
CTRCMC_SYN_UNITS ?= ct rcmc
CTRCMC_SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CTRCMC_SYN_GZ := $(addprefix $(CTRCMC_SYN_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
CTRCMC_SYN_LIBS := $(addprefix $(CTRCMC_SYN_DIR)/lib/,$(notdir $(CTRCMC_SYN_GZ:.gz=))) \
	$(CTRCMC_SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
CTRCMC_SYN_ENV = ROOT=$(ROOT) SYN_LOG2_N=$(CTRCMC_SYN_LOG2_N) SYN_LIBS="$(CTRCMC_SYN_LIBS)" \
	SYN_MACRO_LIBS="$(CTRCMC_SYN_LIB_DIR)/fakeram7_*.lib $(CTRCMC_SYN_LIB_DIR)/fakeregfile_*.lib"

.PHONY: synth-ctrcmc synth-ct-cs

$(CTRCMC_SYN_DIR)/lib/%.lib: $(CTRCMC_SYN_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

# Units run one after the other, and the run fails on negative slack
synth-ctrcmc: $(CTRCMC_SYN_LIBS)
	@for unit in $(CTRCMC_SYN_UNITS); do \
		dir=$(CTRCMC_SYN_DIR)/log2n$(CTRCMC_SYN_LOG2_N)/$$unit; mkdir -p $$dir; \
		top=lip_$${unit}_syn; test -f syn/ctrcmc/$$top.sv || top=lip_$${unit}_pnr; \
		$(CTRCMC_SYN_ENV) SYN_DIR=$$dir SYN_TOP=$$top SYN_FLIST=rtl/$$unit/files.f \
			yosys -q -l $$dir/yosys.log -c syn/ctrcmc/synth.tcl || exit 1; \
		$(CTRCMC_SYN_ENV) SYN_DIR=$$dir SYN_TOP=$$top \
			sta -no_init -exit syn/ctrcmc/sta.tcl > $$dir/timing.txt || exit 1; \
		echo "lip_$$unit: $$(grep -m1 'worst slack' $$dir/timing.txt)," \
			"$$(grep -m1 ' cells$$' $$dir/stat.txt | awk '{print $$1, "cells"}')"; \
	done
	@! grep -h 'worst slack max -' $(foreach unit,$(CTRCMC_SYN_UNITS),$(CTRCMC_SYN_DIR)/log2n$(CTRCMC_SYN_LOG2_N)/$(unit)/timing.txt)

# lip_ct of the CS build, with the transposing buffer and the S1 conversion
synth-ct-cs: $(CTRCMC_SYN_LIBS)
	@dir=$(CTRCMC_SYN_DIR)/log2n$(CTRCMC_SYN_LOG2_N)/ct-cs; mkdir -p $$dir; \
	$(CTRCMC_SYN_ENV) SYN_BUILD=1 SYN_DIR=$$dir SYN_TOP=lip_ct_syn SYN_FLIST=rtl/ct/files.f \
		yosys -q -l $$dir/yosys.log -c syn/ctrcmc/synth.tcl || exit 1; \
	$(CTRCMC_SYN_ENV) SYN_DIR=$$dir SYN_TOP=lip_ct_syn \
		sta -no_init -exit syn/ctrcmc/sta.tcl > $$dir/timing.txt || exit 1; \
	echo "lip_ct, CS build: $$(grep -m1 'worst slack' $$dir/timing.txt)," \
		"$$(grep -m1 ' cells$$' $$dir/stat.txt | awk '{print $$1, "cells"}')"; \
	! grep -h 'worst slack max -' $$dir/timing.txt
