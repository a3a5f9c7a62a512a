# Synthesis and slow-corner setup timing of the whole block (make synth).
# The block is elaborated once with its hierarchy, each unit is synthesized
# alone and in parallel, and OpenSTA times the units alone and linked, then
# the linked block again at the fast corner for hold at every unit input.
SYNTH_LOG2_N ?= 14
SYNTH_BUILDS ?= rd cs
SYNTH_JOBS ?= 4
# SYNTH_UNITS names the units to synthesize again, all if empty. Every other
# unit keeps its netlist only if its elaboration has not changed. With
# SYNTH_REUSE=1 a named unit whose netlist is current is skipped, and
# SYNTH_TIMING=0 stops after synthesis, and SYNTH_TIMING=units times the
# named units alone without linking the block. SYNTH_TIMING=hold runs only
# the hold check of the linked block.
SYNTH_UNITS ?=
SYNTH_TIMING ?= 1
SYNTH_REUSE ?= 0
SYNTH_ASAP7 = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(SYNTH_ASAP7)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
SYNTH_HOLD_LIBS = $(addprefix $(SYNTH_ASAP7)/,asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib)
SYNTH_MACRO_LIBS = $(wildcard $(SYNTH_ASAP7)/fakeram7_*.lib $(SYNTH_ASAP7)/fakeregfile_*.lib)

.PHONY: synth synth-hold $(addprefix synth-,$(SYNTH_BUILDS)) $(addprefix synth-hold-,$(SYNTH_BUILDS))

synth: $(addprefix synth-,$(SYNTH_BUILDS))

# The hold check alone on the netlists of an earlier make synth. Units whose
# elaboration has changed since are synthesized again first.
synth-hold: $(addprefix synth-hold-,$(SYNTH_BUILDS))

$(addprefix synth-hold-,$(SYNTH_BUILDS)): synth-hold-%:
	$(MAKE) --no-print-directory synth-$* SYNTH_REUSE=1 SYNTH_TIMING=hold

$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	ROOT=$(ROOT) SYNTH_DIR=$(BUILD_DIR)/synth/$*-log2n$(SYNTH_LOG2_N) SYNTH_BUILD=$* \
		SYNTH_LOG2_N=$(SYNTH_LOG2_N) SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_PERIOD=3000 \
		SYNTH_UNITS="$(SYNTH_UNITS)" SYNTH_TIMING=$(SYNTH_TIMING) SYNTH_REUSE=$(SYNTH_REUSE) \
		SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_HOLD_LIBS="$(SYNTH_HOLD_LIBS)" \
		SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" bash syn/synth/run.sh
