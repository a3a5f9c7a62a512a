# lip_dce unit test
DCE_BUILD := $(BUILD_DIR)/unit-dce
DCE_SOURCES := rtl/lip_pkg.sv rtl/if/lip_pass_if.sv rtl/if/lip_raw_if.sv rtl/if/lip_wr_if.sv \
	-f rtl/common/files.f -f rtl/dce/files.f -f rtl/dce/chk.f dv/unit/dce/tb_dce.sv
DCE_DEPS := $(wildcard rtl/lip_pkg.sv rtl/if/*.sv rtl/common/*.sv rtl/dce/* dv/unit/dce/*)

.PHONY: test-dce
UNIT_TESTS += test-dce

$(DCE_BUILD)/Vtb_dce: $(DCE_DEPS)
	@mkdir -p $(DCE_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_dce --Mdir $(DCE_BUILD)/obj -o ../Vtb_dce \
		$(DCE_SOURCES) $(ROOT)/dv/unit/dce/dce_dpi.c

test-dce: $(DCE_BUILD)/Vtb_dce
	cd $(DCE_BUILD) && ./Vtb_dce $(SIM_ARGS) $(if $(SLOW),+slow)
