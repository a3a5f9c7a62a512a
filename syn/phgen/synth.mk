# Synthesis and setup timing of lip_phgen and lip_spmul, each alone, ASAP7 slow corner
PHGEN_SYN_DIR := $(BUILD_DIR)/syn-phgen
PHGEN_SYN_LOG2_N ?= 10
PHGEN_SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PHGEN_SYN_GZ := $(addprefix $(PHGEN_SYN_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
PHGEN_SYN_LIBS := $(addprefix $(PHGEN_SYN_DIR)/lib/,$(notdir $(PHGEN_SYN_GZ:.gz=))) \
	$(PHGEN_SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
PHGEN_SYN_ENV = ROOT=$(ROOT) SYN_LOG2_N=$(PHGEN_SYN_LOG2_N) SYN_LIBS="$(PHGEN_SYN_LIBS)" \
	SYN_MACRO_LIBS="$(PHGEN_SYN_LIB_DIR)/fakeram7_*.lib"

.PHONY: synth-phgen synth-phgen-cs

$(PHGEN_SYN_DIR)/lib/%.lib: $(PHGEN_SYN_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

# One run per unit, each through its layout wrapper, so that both flows
# flatten its ports the same way. Both targets fail on negative slack.
PHGEN_SYN_WRAPPERS := syn/pnr/wrap/lip_phgen_pnr.sv syn/pnr/wrap/lip_spmul_pnr.sv

synth-phgen: $(PHGEN_SYN_LIBS)
	@for wrapper in $(PHGEN_SYN_WRAPPERS); do \
		top=$$(basename $$wrapper .sv); unit=$$(echo $$top | cut -d_ -f2); \
		dir=$(PHGEN_SYN_DIR)/$$unit; mkdir -p $$dir; \
		$(PHGEN_SYN_ENV) SYN_DIR=$$dir SYN_TOP=$$top SYN_WRAPPER=$$wrapper SYN_FLISTS=rtl/$$unit/files.f \
			yosys -q -l $$dir/yosys.log -c syn/phgen/synth.tcl || exit 1; \
		$(PHGEN_SYN_ENV) SYN_DIR=$$dir SYN_TOP=$$top \
			sta -no_init -exit syn/phgen/sta.tcl > $$dir/timing.txt || exit 1; \
		echo "lip_$$unit: $$(grep -m1 'worst slack' $$dir/timing.txt) ps," \
			"$$(awk '/ cells$$/ {print $$1; exit}' $$dir/stat.txt) cells"; \
	done
	@! grep -h 'worst slack max -' $(foreach wrapper,$(PHGEN_SYN_WRAPPERS),$(PHGEN_SYN_DIR)/$(word 2,$(subst _, ,$(notdir $(wrapper))))/timing.txt)

# One chirp scaling geometry engine of the CS build, through its layout
# wrapper. The engine has no size parameter, and the LOG2_N that synth.tcl
# passes is ignored.
synth-phgen-cs: $(PHGEN_SYN_LIBS)
	@dir=$(PHGEN_SYN_DIR)/cs-geo; mkdir -p $$dir; \
	$(PHGEN_SYN_ENV) SYN_DIR=$$dir SYN_TOP=lip_phgen_cs_geo_pnr \
		SYN_WRAPPER=syn/pnr/wrap/lip_phgen_cs_geo_pnr.sv SYN_FLISTS=rtl/phgen/files.f \
		yosys -q -l $$dir/yosys.log -c syn/phgen/synth.tcl || exit 1; \
	$(PHGEN_SYN_ENV) SYN_DIR=$$dir SYN_TOP=lip_phgen_cs_geo_pnr \
		sta -no_init -exit syn/phgen/sta.tcl > $$dir/timing.txt || exit 1; \
	echo "lip_phgen_cs_geo: $$(grep -m1 'worst slack' $$dir/timing.txt) ps," \
		"$$(awk '/ cells$$/ {print $$1; exit}' $$dir/stat.txt) cells"; \
	! grep -h 'worst slack max -' $$dir/timing.txt
