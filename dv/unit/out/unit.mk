# lip_out unit test
OUT_BUILD := $(BUILD_DIR)/unit-out
OUT_TB := dv/unit/ingest/tb_axi_wr_mem.sv dv/unit/out/tb_out.sv dv/unit/out/out_ref.c

.PHONY: build-out test-out
UNIT_TESTS += test-out
OUT_BINS := $(OUT_BUILD)/obj/Vtb_out
UNIT_BINS += $(OUT_BINS)
build-out: $(OUT_BINS)

$(OUT_BUILD)/obj/Vtb_out: $(UNIT_DEPS) $(wildcard dv/unit/out/* dv/unit/ingest/tb_axi_wr_mem.sv)
	@mkdir -p $(OUT_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --timescale 1ns/1ps --top-module tb_out -Mdir $(@D) \
		rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f -f rtl/out/files.f $(OUT_TB)

test-out: $(OUT_BUILD)/obj/Vtb_out
	$< $(SIM_ARGS) $(if $(filter 1,$(SLOW)),+passes=200)
