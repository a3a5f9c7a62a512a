# lip_csr unit test
CSR_BUILD := $(BUILD_DIR)/unit-csr
CSR_SOURCES := rtl/lip_pkg.sv rtl/if/lip_apb_if.sv rtl/if/lip_job_if.sv rtl/if/lip_ingest_if.sv \
	$(shell cat rtl/csr/files.f rtl/csr/chk.f) dv/unit/csr/tb_csr.sv

.PHONY: build-csr test-csr
UNIT_TESTS += test-csr
CSR_BINS := $(CSR_BUILD)/tb_csr
UNIT_BINS += $(CSR_BINS)
build-csr: $(CSR_BINS)

$(CSR_BUILD)/tb_csr: $(UNIT_DEPS) $(wildcard dv/unit/csr/*)
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --timescale 1ns/1ps --top-module tb_csr -Mdir $(CSR_BUILD) -o tb_csr \
		-CFLAGS -I$(ROOT)/sw $(CSR_SOURCES) $(ROOT)/dv/unit/csr/lip_regs_table.c >$(CSR_BUILD)/build.log 2>&1 \
		|| { tail -40 $(CSR_BUILD)/build.log; exit 1; }

test-csr: $(CSR_BUILD)/tb_csr
	$< $(SIM_ARGS)
