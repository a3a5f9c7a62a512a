# lip_ct unit test, RD and CS builds
CT_BUILD := $(BUILD_DIR)/unit-ct
CT_SOURCES := rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f -f rtl/ct/files.f \
	dv/unit/ct/tb_ct.sv
CT_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/ct/*)

.PHONY: build-ct test-ct build-ct-rd build-ct-cs test-ct-rd test-ct-cs
UNIT_TESTS += test-ct
CT_BINS := $(CT_BUILD)/obj/tb_ct $(CT_BUILD)/obj-cs/tb_ct
UNIT_BINS += $(CT_BINS)
build-ct: $(CT_BINS)
build-ct-rd: $(CT_BUILD)/obj/tb_ct
build-ct-cs: $(CT_BUILD)/obj-cs/tb_ct
test-ct: test-ct-rd test-ct-cs

$(CT_BUILD)/obj/tb_ct: $(CT_DEPS)
	@mkdir -p $(CT_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_ct -GBUILD=0 -Mdir $(@D) $(CT_SOURCES) -o tb_ct

$(CT_BUILD)/obj-cs/tb_ct: $(CT_DEPS)
	@mkdir -p $(CT_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_ct -GBUILD=1 -Mdir $(@D) $(CT_SOURCES) -o tb_ct

test-ct-rd: $(CT_BUILD)/obj/tb_ct
	$< $(SIM_ARGS)

test-ct-cs: $(CT_BUILD)/obj-cs/tb_ct
	$< $(SIM_ARGS)
