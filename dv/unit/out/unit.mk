# lip_out unit test
OUT_BUILD := $(BUILD_DIR)/unit-out
OUT_TB := dv/unit/ingest/tb_axi_wr_mem.sv dv/unit/out/tb_out.sv dv/unit/out/out_ref.c

.PHONY: test-out
test-out:
	mkdir -p $(OUT_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ns/1ps -CFLAGS -O0 --top-module tb_out -Mdir $(OUT_BUILD)/obj \
		rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f -f rtl/out/files.f $(OUT_TB)
	$(OUT_BUILD)/obj/Vtb_out $(SIM_ARGS) $(if $(filter 1,$(SLOW)),+passes=200)

UNIT_TESTS += test-out
