# lip_axi against an AXI slave model with random latency, backpressure and
# error responses
AXI_BUILD := $(BUILD_DIR)/unit-axi

.PHONY: build-axi test-axi
UNIT_TESTS += test-axi
AXI_BINS := $(AXI_BUILD)/tb_axi
UNIT_BINS += $(AXI_BINS)
build-axi: $(AXI_BINS)

$(AXI_BUILD)/tb_axi: $(UNIT_DEPS) $(wildcard dv/unit/axi/*)
	@mkdir -p $(AXI_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(AXI_BUILD) --top-module tb_axi -o tb_axi \
		rtl/lip_pkg.sv rtl/if/lip_wr_if.sv rtl/if/lip_rd_if.sv rtl/if/lip_evt_if.sv \
		-f rtl/common/files.f -f rtl/axi/files.f dv/unit/axi/tb_axi.sv > $(AXI_BUILD)/build.log

test-axi: $(AXI_BUILD)/tb_axi
	$< $(SIM_ARGS)
