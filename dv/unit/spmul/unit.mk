# lip_spmul unit test
SPMUL_BUILD := $(BUILD_DIR)/unit-spmul

.PHONY: test-spmul
UNIT_TESTS += test-spmul

test-spmul:
	@mkdir -p $(SPMUL_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(SPMUL_BUILD) --top-module tb_spmul -o tb_spmul \
		-CFLAGS -I$(ROOT)/dv/model \
		rtl/lip_pkg.sv rtl/if/lip_stream_if.sv rtl/if/lip_phasor_if.sv rtl/if/lip_pass_if.sv \
		-f rtl/common/files.f -f rtl/spmul/files.f dv/unit/spmul/tb_spmul.sv \
		dv/unit/spmul/spmul_dpi.c dv/model/lip_fp.c > $(SPMUL_BUILD)/build.log
	$(SPMUL_BUILD)/tb_spmul $(SIM_ARGS)
