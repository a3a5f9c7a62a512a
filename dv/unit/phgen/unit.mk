# lip_phgen unit test
PHGEN_BUILD := $(BUILD_DIR)/unit-phgen

.PHONY: test-phgen
UNIT_TESTS += test-phgen

test-phgen:
	@mkdir -p $(PHGEN_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(PHGEN_BUILD) --top-module tb_phgen -o tb_phgen \
		-CFLAGS -I$(ROOT)/dv/model \
		rtl/lip_pkg.sv rtl/tables/lip_sincos_pkg.sv \
		rtl/if/lip_stream_if.sv rtl/if/lip_phasor_if.sv rtl/if/lip_shift_if.sv rtl/if/lip_pass_if.sv \
		-f rtl/common/files.f -f rtl/phgen/files.f dv/unit/phgen/tb_phgen.sv \
		dv/unit/phgen/phgen_ref.c dv/model/lip_fp.c > $(PHGEN_BUILD)/build.log
	$(PHGEN_BUILD)/tb_phgen $(SIM_ARGS) $(if $(SLOW),+slow)
