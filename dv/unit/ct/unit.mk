# lip_ct unit test, RD and CS builds
CT_BUILD := $(BUILD_DIR)/unit-ct
CT_SOURCES := rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f -f rtl/ct/files.f \
	dv/unit/ct/tb_ct.sv

.PHONY: test-ct test-ct-rd test-ct-cs
test-ct: test-ct-rd test-ct-cs

test-ct-rd:
	mkdir -p $(CT_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_ct -GBUILD=0 -Mdir $(CT_BUILD)/obj $(CT_SOURCES) -o tb_ct
	$(CT_BUILD)/obj/tb_ct $(SIM_ARGS)

test-ct-cs:
	mkdir -p $(CT_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_ct -GBUILD=1 -Mdir $(CT_BUILD)/obj-cs $(CT_SOURCES) -o tb_ct
	$(CT_BUILD)/obj-cs/tb_ct $(SIM_ARGS)

UNIT_TESTS += test-ct
