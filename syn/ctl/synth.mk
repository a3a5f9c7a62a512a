# Synthesis and setup timing of the control units, each alone, ASAP7 slow corner
CTL_SYN_DIR := $(BUILD_DIR)/syn-ctl
CTL_SYN_LOG2_N ?= 10
CTL_SYN_BUILD ?= 0
CTL_SYN_UNITS ?= ingest out dce seq csr
CTL_SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CTL_SYN_GZ := $(addprefix $(CTL_SYN_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
CTL_SYN_LIBS := $(addprefix $(CTL_SYN_DIR)/lib/,$(notdir $(CTL_SYN_GZ:.gz=))) \
	$(CTL_SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
CTL_SYN_ENV = ROOT=$(ROOT) SYN_LOG2_N=$(CTL_SYN_LOG2_N) SYN_BUILD=$(CTL_SYN_BUILD) SYN_LIBS="$(CTL_SYN_LIBS)" \
	SYN_MACRO_LIBS="$(CTL_SYN_LIB_DIR)/fake*.lib"

.PHONY: synth-ctl

$(CTL_SYN_DIR)/lib/%.lib: $(CTL_SYN_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

# One unit at a time, lip_out through its flat wrapper because its input has two lanes
synth-ctl: $(CTL_SYN_LIBS)
	@status=0; for unit in $(CTL_SYN_UNITS); do \
		dir=$(CTL_SYN_DIR)/build$(CTL_SYN_BUILD)-log2n$(CTL_SYN_LOG2_N)/$$unit; mkdir -p $$dir; \
		top=lip_$$unit; test -f syn/ctl/lip_$${unit}_syn.sv && top=lip_$${unit}_syn; \
		$(CTL_SYN_ENV) SYN_DIR=$$dir SYN_TOP=$$top SYN_FLISTS=rtl/$$unit/files.f \
			yosys -q -l $$dir/yosys.log -c syn/ctl/synth.tcl || exit 1; \
		$(CTL_SYN_ENV) SYN_DIR=$$dir SYN_TOP=$$top \
			sta -no_init -exit syn/ctl/sta.tcl > $$dir/timing.txt || exit 1; \
		slack=$$(awk '/^worst slack/ {print $$4}' $$dir/timing.txt); \
		cells=$$(awk '$$NF == "cells" {print $$1; exit}' $$dir/stat.txt); \
		echo "lip_$$unit: worst slack $$slack ps, $$cells cells"; \
		awk -v s="$$slack" 'BEGIN {exit !(s == "" || s < 0)}' && status=1; \
	done; exit $$status
