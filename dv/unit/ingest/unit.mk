# lip_ingest unit test
INGEST_BUILD := $(BUILD_DIR)/unit-ingest
INGEST_TB := dv/unit/ingest/tb_ingest_model_pkg.sv dv/unit/ingest/tb_axi_wr_mem.sv dv/unit/ingest/tb_ingest_order.sv dv/unit/ingest/tb_digitizer.sv dv/unit/ingest/tb_ingest.sv

.PHONY: test-ingest
test-ingest:
	mkdir -p $(INGEST_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ns/1ps -CFLAGS -O0 --top-module tb_ingest -Mdir $(INGEST_BUILD)/obj \
		rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f \
		-f rtl/ingest/files.f $(INGEST_TB)
	$(INGEST_BUILD)/obj/Vtb_ingest $(SIM_ARGS) $(if $(filter 1,$(SLOW)),+batches=200)

UNIT_TESTS += test-ingest
