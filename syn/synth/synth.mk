# Synthesis and slow-corner setup timing of the whole block (make synth)
SYNTH_LOG2_N ?= 14
SYNTH_DIR = $(BUILD_DIR)/synth/log2n$(SYNTH_LOG2_N)
SYNTH_ASAP7 = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_ENV = ROOT=$(ROOT) SYNTH_DIR=$(SYNTH_DIR) SYNTH_TOP=lip_top SYNTH_PERIOD=3000 \
	SYNTH_FLISTS=rtl/rd.f SYNTH_EXTRA= SYNTH_PARAMS="BUILD 0 LOG2_N $(SYNTH_LOG2_N)" \
	SYNTH_LIBS="$(addprefix $(SYNTH_ASAP7)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)" \
	SYNTH_MACRO_LIBS="$(wildcard $(SYNTH_ASAP7)/fakeram7_*.lib $(SYNTH_ASAP7)/fakeregfile_*.lib)"
SYNTH_TIMEOUT ?= 3h

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	$(SYNTH_ENV) timeout $(SYNTH_TIMEOUT) yosys -q -l $(SYNTH_DIR)/yosys.log -c syn/synth/synth.tcl \
		|| { echo "synth: yosys failed or timed out, see $(SYNTH_DIR)/yosys.log"; exit 1; }; \
	echo "synth lip_top: yosys took $$(( $$(date +%s) - start )) s"
	@$(SYNTH_ENV) timeout 1h sta -no_init -exit syn/synth/sta.tcl | tee $(SYNTH_DIR)/summary.txt
	@for item in cells macros "worst setup slack" "worst path from" "worst path to"; do \
		grep -q "^synth lip_top: $$item" $(SYNTH_DIR)/summary.txt \
			|| { echo "synth: no $$item in the timing report"; exit 1; }; \
	done
