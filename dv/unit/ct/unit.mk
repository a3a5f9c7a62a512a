# lip_ct unit test
CT_BUILD := $(BUILD_DIR)/unit-ct
CT_SOURCES := rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f -f rtl/ct/files.f \
	dv/unit/ct/tb_ct.sv

.PHONY: test-ct
test-ct:
	mkdir -p $(CT_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_ct -Mdir $(CT_BUILD)/obj $(CT_SOURCES) -o tb_ct
	$(CT_BUILD)/obj/tb_ct $(SIM_ARGS)

UNIT_TESTS += test-ct
