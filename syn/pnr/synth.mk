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
