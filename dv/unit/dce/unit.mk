# lip_dce unit test, pass A in the RD build and pass S1 in the CS build
DCE_BUILD := $(BUILD_DIR)/unit-dce
DCE_SOURCES := rtl/lip_pkg.sv rtl/if/lip_pass_if.sv rtl/if/lip_raw_if.sv rtl/if/lip_wr_if.sv \
	-f rtl/common/files.f -f rtl/dce/files.f -f rtl/dce/chk.f dv/unit/dce/tb_dce.sv
DCE_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/dce/*)

.PHONY: build-dce test-dce build-dce-rd build-dce-cs test-dce-rd test-dce-cs
UNIT_TESTS += test-dce
DCE_BINS := $(DCE_BUILD)/Vtb_dce $(DCE_BUILD)/Vtb_dce_cs
UNIT_BINS += $(DCE_BINS)
build-dce: $(DCE_BINS)
build-dce-rd: $(DCE_BUILD)/Vtb_dce
build-dce-cs: $(DCE_BUILD)/Vtb_dce_cs
test-dce: test-dce-rd test-dce-cs

$(DCE_BUILD)/Vtb_dce: $(DCE_DEPS)
	@mkdir -p $(DCE_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_dce --Mdir $(DCE_BUILD)/obj -o ../Vtb_dce \
		$(DCE_SOURCES) $(ROOT)/dv/unit/dce/dce_dpi.c

$(DCE_BUILD)/Vtb_dce_cs: $(DCE_DEPS)
	@mkdir -p $(DCE_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_dce -GBUILD=1 --Mdir $(DCE_BUILD)/obj-cs -o ../Vtb_dce_cs \
		$(DCE_SOURCES) $(ROOT)/dv/unit/dce/dce_dpi.c

test-dce-rd: $(DCE_BUILD)/Vtb_dce
	cd $(DCE_BUILD) && ./Vtb_dce $(SIM_ARGS) $(if $(SLOW),+slow)

test-dce-cs: $(DCE_BUILD)/Vtb_dce_cs
	cd $(DCE_BUILD) && ./Vtb_dce_cs $(SIM_ARGS) $(if $(SLOW),+slow)
