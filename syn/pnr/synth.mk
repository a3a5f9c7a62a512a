# Unit layout through the OpenROAD flow (make pnr PNR_UNIT=<unit>)
PNR_UNIT ?= csr
PNR_CORES ?= 2
PNR_DIR = $(BUILD_DIR)/pnr/$(PNR_UNIT)
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk \
	PNR_UNIT=$(PNR_UNIT) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check pnr-clean pnr-synth pnr-elab

pnr:
	@mkdir -p $(PNR_DIR)
	@echo "pnr $(PNR_UNIT): flow log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1; status=$$?; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/wall_seconds; \
	if [ $$status -ne 0 ]; then tail -30 $(PNR_DIR)/flow.log; echo "pnr $(PNR_UNIT): flow failed"; exit 1; fi
	@$(MAKE) --no-print-directory pnr-check PNR_UNIT=$(PNR_UNIT)

pnr-check:
	@$(PNR_FLOW) run RUN_SCRIPT=$(ROOT)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=7_signoff > /dev/null 2>&1 \
		|| echo "pnr $(PNR_UNIT): signoff report failed"
	@PNR_DIR=$(PNR_DIR) PNR_UNIT=$(PNR_UNIT) bash syn/pnr/check.sh

pnr-clean:
	rm -rf $(PNR_DIR)

# The flow's synthesis step alone, for the cell count of a unit or part
pnr-synth:
	@mkdir -p $(PNR_DIR)
	@$(PNR_FLOW) synth > $(PNR_DIR)/synth.log 2>&1 || { tail -30 $(PNR_DIR)/synth.log; echo "pnr $(PNR_UNIT): synthesis failed"; exit 1; }
	@stat=$(PNR_DIR)/reports/asap7/lip_$(PNR_UNIT)/base/synth_stat.txt; \
	cells=$$(awk '/ cells$$/ {print $$1; exit}' $$stat 2>/dev/null); \
	test -n "$$cells" || { echo "pnr $(PNR_UNIT): no cell count in $$stat"; exit 1; }; \
	echo "pnr $(PNR_UNIT): $$cells cells after synthesis"

# Every layout wrapper elaborated by slang against the current RTL, with the
# flow's own file list and parameters
PNR_WRAPPED = $(patsubst syn/pnr/wrap/lip_%_pnr.sv,%,$(wildcard syn/pnr/wrap/lip_*_pnr.sv))

pnr-elab:
	@failed=0; for unit in $(PNR_WRAPPED); do \
		vars=$$($(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk \
			PNR_UNIT=$$unit WORK_HOME=$(BUILD_DIR)/pnr/$$unit print-VERILOG_FILES print-VERILOG_TOP_PARAMS); \
		files=$$(echo "$$vars" | sed -n 's/^VERILOG_FILES: //p'); \
		params=$$(echo "$$vars" | sed -n 's/^VERILOG_TOP_PARAMS: //p' | awk '{for (i = 1; i < NF; i += 2) printf "-G %s=%s ", $$i, $$(i + 1)}'); \
		if slang -D LIP_ASAP7 --top lip_$${unit}_pnr $$params $$files -f rtl/common/macro_models/files.f --quiet; then \
			echo "pnr-elab $$unit: elaborated $$params"; \
		else \
			echo "pnr-elab $$unit: FAILED"; failed=1; \
		fi; \
	done; exit $$failed

# Gate-level reset check of a unit netlist from the flow's synthesis
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GLS_NETLIST = $(BUILD_DIR)/pnr/$*/results/asap7/lip_$*/base/1_2_yosys.v

gls-%:
	@test -f $(GLS_NETLIST) || $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk \
		PNR_UNIT=$* WORK_HOME=$(BUILD_DIR)/pnr/$* NUM_CORES=$(PNR_CORES) $(GLS_NETLIST)
	@mkdir -p $(BUILD_DIR)/gls-$*
	iverilog -g2012 -o $(BUILD_DIR)/gls-$*/sim.vvp -s lip_$*_gls_tb rtl/lip_pkg.sv $(GLS_CELLS) \
		$(GLS_NETLIST) syn/pnr/gls/lip_$*_gls_tb.sv 2> $(BUILD_DIR)/gls-$*/iverilog.log \
		|| { cat $(BUILD_DIR)/gls-$*/iverilog.log; exit 1; }
	vvp -n $(BUILD_DIR)/gls-$*/sim.vvp | tee $(BUILD_DIR)/gls-$*/sim.log
	@grep -q "gls: [0-9]* passed, 0 failed" $(BUILD_DIR)/gls-$*/sim.log

# Gate-level runs of the whole RD block, synthesized by make synth-rd at the
# smallest size that runs a legal job (256 x 256). The largest datapath units
# stay at RTL, because the whole netlist does not fit in memory in either
# simulator.
GLS_LOG2_N ?= 8
GLS_RTL_UNITS ?= fft0 fft1 rcmc phgen out
GLS_SYNTH_DIR = $(BUILD_DIR)/synth/rd-log2n$(GLS_LOG2_N)
GLS_MACROS = $(wildcard rtl/common/macro_models/fake*.sv)
GLS_TOP_DIR = $(BUILD_DIR)/gls-top
GLS_TB_BIN = $(GLS_TOP_DIR)/Vtb_top

.PHONY: gls-top-reset gls-top-chain

$(GLS_SYNTH_DIR)/summary.txt: $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f)
	$(MAKE) --no-print-directory synth-rd SYNTH_LOG2_N=$(GLS_LOG2_N) SYNTH_JOBS=2

$(GLS_TOP_DIR)/gates_flat.v: $(GLS_SYNTH_DIR)/summary.txt syn/pnr/gls/split.tcl
	@mkdir -p $(GLS_TOP_DIR)
	GLS_SYNTH_DIR=$(GLS_SYNTH_DIR) GLS_DIR=$(GLS_TOP_DIR) GLS_RTL_UNITS="$(GLS_RTL_UNITS)" \
		GLS_MACROS="$(GLS_MACROS)" GLS_CELL_LIBS="$(SYNTH_LIBS)" \
		yosys -q -l $(GLS_TOP_DIR)/split.log -c syn/pnr/gls/split.tcl

# Started from X in Icarus, with the memory and digitizers idle
gls-top-reset: $(GLS_TOP_DIR)/gates_flat.v
	iverilog -g2012 -DGLS_LOG2_N=$(GLS_LOG2_N) -o $(GLS_TOP_DIR)/reset.vvp -s lip_top_gls_tb $(GLS_CELLS) \
		$(GLS_MACROS) $(GLS_TOP_DIR)/rtl_units.v $$(cat $(GLS_TOP_DIR)/gate_files.txt) \
		syn/pnr/gls/lip_top_gls_tb.sv 2> $(GLS_TOP_DIR)/iverilog.log \
		|| { cat $(GLS_TOP_DIR)/iverilog.log; exit 1; }
	vvp -n $(GLS_TOP_DIR)/reset.vvp | tee $(GLS_TOP_DIR)/reset.log
	@grep -q "lip_top gls: [1-9][0-9]* passed, 0 failed" $(GLS_TOP_DIR)/reset.log

# The top-level testbench on the netlist. The netlist's lip_top has no
# parameters left, so the testbench's BUILD override is let through. The
# C++ is built at -O0 to keep the compile of the gate netlist short.
$(GLS_TB_BIN): $(GLS_TOP_DIR)/gates_flat.v $(TB_SV) $(wildcard dv/top/*.svh) $(TB_LIB)
	$(VERILATOR) $(VFLAGS_SIM) -CFLAGS -O0 -Wno-PINNOTFOUND --timescale 1ns/1ps --top-module tb_top -GBuild=0 \
		-Mdir $(GLS_TOP_DIR)/obj -o $(GLS_TB_BIN) -Idv/top $(GLS_MACROS) $(GLS_TOP_DIR)/rtl_units.v \
		$(GLS_TOP_DIR)/gates_flat.v $(TB_SV) $(TB_LIB) -LDFLAGS -lm

gls-top-chain: $(GLS_TB_BIN)
	cd $(GLS_TOP_DIR) && set -o pipefail && \
		$(GLS_TB_BIN) $(SIM_ARGS) +verilator+seed+14 +test=preload +seed=14 +size=$(GLS_LOG2_N) | tee chain.log
