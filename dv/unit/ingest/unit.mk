# lip_ingest unit test, RD and CS builds
INGEST_BUILD := $(BUILD_DIR)/unit-ingest
INGEST_TB := dv/unit/ingest/tb_ingest_model_pkg.sv dv/unit/ingest/tb_axi_wr_mem.sv dv/unit/ingest/tb_ingest_order.sv dv/unit/ingest/tb_digitizer.sv dv/unit/ingest/tb_ingest.sv
INGEST_SOURCES := rtl/lip_pkg.sv rtl/if/*.sv -f rtl/common/files.f -f rtl/ingest/files.f $(INGEST_TB)
INGEST_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/ingest/*)

.PHONY: build-ingest test-ingest build-ingest-rd build-ingest-cs test-ingest-rd test-ingest-cs
UNIT_TESTS += test-ingest
INGEST_BINS := $(INGEST_BUILD)/obj/Vtb_ingest $(INGEST_BUILD)/obj-cs/Vtb_ingest
UNIT_BINS += $(INGEST_BINS)
build-ingest: $(INGEST_BINS)
build-ingest-rd: $(INGEST_BUILD)/obj/Vtb_ingest
build-ingest-cs: $(INGEST_BUILD)/obj-cs/Vtb_ingest
test-ingest: test-ingest-rd test-ingest-cs

$(INGEST_BUILD)/obj/Vtb_ingest: $(INGEST_DEPS)
	@mkdir -p $(INGEST_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --timescale 1ns/1ps --top-module tb_ingest -Mdir $(@D) \
		$(INGEST_SOURCES)

$(INGEST_BUILD)/obj-cs/Vtb_ingest: $(INGEST_DEPS)
	@mkdir -p $(INGEST_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --timescale 1ns/1ps --top-module tb_ingest -GBUILD=1 -Mdir $(@D) \
		$(INGEST_SOURCES)

test-ingest-rd: $(INGEST_BUILD)/obj/Vtb_ingest
	$< $(SIM_ARGS) $(if $(filter 1,$(SLOW)),+batches=200)

test-ingest-cs: $(INGEST_BUILD)/obj-cs/Vtb_ingest
	$< $(SIM_ARGS) $(if $(filter 1,$(SLOW)),+batches=200)
