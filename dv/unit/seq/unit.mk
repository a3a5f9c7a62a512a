# lip_seq unit test, RD and CS builds
SEQ_BUILD := $(BUILD_DIR)/unit-seq
SEQ_SOURCES := rtl/lip_pkg.sv rtl/if/lip_job_if.sv rtl/if/lip_pass_if.sv rtl/if/lip_evt_if.sv \
	rtl/if/lip_ingest_if.sv $(shell cat rtl/seq/files.f rtl/seq/chk.f) dv/unit/seq/tb_seq.sv

.PHONY: test-seq test-seq-rd test-seq-cs
test-seq: test-seq-rd test-seq-cs

test-seq-rd:
	mkdir -p $(SEQ_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ns/1ps -CFLAGS -O0 --top-module tb_seq -GBUILD=0 -Mdir $(SEQ_BUILD) -o tb_seq $(SEQ_SOURCES) \
		>$(SEQ_BUILD)/build.log 2>&1 || { tail -40 $(SEQ_BUILD)/build.log; exit 1; }
	$(SEQ_BUILD)/tb_seq $(SIM_ARGS)

test-seq-cs:
	mkdir -p $(SEQ_BUILD)-cs
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ns/1ps -CFLAGS -O0 --top-module tb_seq -GBUILD=1 -Mdir $(SEQ_BUILD)-cs -o tb_seq $(SEQ_SOURCES) \
		>$(SEQ_BUILD)-cs/build.log 2>&1 || { tail -40 $(SEQ_BUILD)-cs/build.log; exit 1; }
	$(SEQ_BUILD)-cs/tb_seq $(SIM_ARGS)

UNIT_TESTS += test-seq
