# Synthesis and setup timing of lip_fft alone, ASAP7 slow corner
FFT_SYN_DIR := $(BUILD_DIR)/syn-fft
FFT_SYN_LOG2_N ?= 10
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
FFT_SYN_GZ := $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
FFT_SYN_LIBS := $(addprefix $(FFT_SYN_DIR)/lib/,$(notdir $(FFT_SYN_GZ:.gz=))) \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

.PHONY: synth-fft

$(FFT_SYN_DIR)/lib/%.lib: $(ASAP7_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

synth-fft: $(FFT_SYN_LIBS)
	@mkdir -p $(FFT_SYN_DIR)
	ROOT=$(ROOT) SYN_DIR=$(FFT_SYN_DIR) FFT_LOG2_N=$(FFT_SYN_LOG2_N) SYN_LIBS="$(FFT_SYN_LIBS)" \
		SYN_MACRO_LIBS="$(ASAP7_LIB_DIR)/fakeram7_*.lib" \
		yosys -q -l $(FFT_SYN_DIR)/yosys.log -c syn/fft/synth.tcl
	set -o pipefail; ROOT=$(ROOT) SYN_DIR=$(FFT_SYN_DIR) SYN_LIBS="$(FFT_SYN_LIBS)" \
		SYN_MACRO_LIBS="$(ASAP7_LIB_DIR)/fakeram7_*.lib" \
		sta -no_init -exit syn/fft/sta.tcl | tee $(FFT_SYN_DIR)/timing.txt
	grep -A60 "Chip area" $(FFT_SYN_DIR)/stat.txt | head -5
	! grep 'worst slack max -' $(FFT_SYN_DIR)/timing.txt
