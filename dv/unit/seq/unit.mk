# lip_seq unit test, RD and CS builds
SEQ_BUILD := $(BUILD_DIR)/unit-seq
SEQ_SOURCES := rtl/lip_pkg.sv rtl/common/lip_ram_pkg.sv rtl/common/lip_ram_1r1w.sv rtl/if/lip_job_if.sv rtl/if/lip_pass_if.sv rtl/if/lip_evt_if.sv \
	rtl/if/lip_ingest_if.sv $(shell cat rtl/seq/files.f rtl/seq/chk.f) dv/unit/seq/tb_seq.sv
SEQ_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/seq/*)

.PHONY: build-seq test-seq build-seq-rd build-seq-cs test-seq-rd test-seq-cs
UNIT_TESTS += test-seq
SEQ_BINS := $(SEQ_BUILD)/tb_seq $(SEQ_BUILD)-cs/tb_seq
UNIT_BINS += $(SEQ_BINS)
build-seq: $(SEQ_BINS)
build-seq-rd: $(SEQ_BUILD)/tb_seq
build-seq-cs: $(SEQ_BUILD)-cs/tb_seq
test-seq: test-seq-rd test-seq-cs

$(SEQ_BUILD)/tb_seq: $(SEQ_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --timescale 1ns/1ps --top-module tb_seq -GBUILD=0 -Mdir $(@D) -o tb_seq $(SEQ_SOURCES) \
		>$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(SEQ_BUILD)-cs/tb_seq: $(SEQ_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --timescale 1ns/1ps --top-module tb_seq -GBUILD=1 -Mdir $(@D) -o tb_seq $(SEQ_SOURCES) \
		>$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-seq-rd: $(SEQ_BUILD)/tb_seq
	$< $(SIM_ARGS)

test-seq-cs: $(SEQ_BUILD)-cs/tb_seq
	$< $(SIM_ARGS)
