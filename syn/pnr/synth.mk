# Unit layout through the OpenROAD flow (make pnr PNR_UNIT=<unit>)
PNR_UNIT ?= csr
PNR_CORES ?= 2
PNR_DIR = $(BUILD_DIR)/pnr/$(PNR_UNIT)
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk \
	PNR_UNIT=$(PNR_UNIT) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check pnr-clean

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
