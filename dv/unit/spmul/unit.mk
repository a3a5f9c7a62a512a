# lip_spmul unit test, RD and CS builds
SPMUL_BUILD := $(BUILD_DIR)/unit-spmul
SPMUL_CS_BUILD := $(BUILD_DIR)/unit-spmul-cs
SPMUL_SOURCES := rtl/lip_pkg.sv rtl/if/lip_stream_if.sv rtl/if/lip_phasor_if.sv \
	rtl/if/lip_pass_if.sv -f rtl/common/files.f -f rtl/spmul/files.f \
	dv/unit/spmul/tb_spmul.sv dv/unit/common/fp_dpi.c dv/model/lip_fp.c
SPMUL_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/spmul/*)

.PHONY: build-spmul test-spmul build-spmul-rd build-spmul-cs test-spmul-rd test-spmul-cs
UNIT_TESTS += test-spmul
SPMUL_BINS := $(SPMUL_BUILD)/tb_spmul $(SPMUL_CS_BUILD)/tb_spmul
UNIT_BINS += $(SPMUL_BINS)
build-spmul: $(SPMUL_BINS)
build-spmul-rd: $(SPMUL_BUILD)/tb_spmul
build-spmul-cs: $(SPMUL_CS_BUILD)/tb_spmul
test-spmul: test-spmul-rd test-spmul-cs

$(SPMUL_BUILD)/tb_spmul: $(SPMUL_DEPS)
	@mkdir -p $(SPMUL_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(SPMUL_BUILD) --top-module tb_spmul -o tb_spmul \
		-CFLAGS -I$(ROOT)/dv/model +incdir+dv/unit/spmul \
		$(SPMUL_SOURCES) > $(SPMUL_BUILD)/build.log

$(SPMUL_CS_BUILD)/tb_spmul: $(SPMUL_DEPS)
	@mkdir -p $(SPMUL_CS_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(SPMUL_CS_BUILD) --top-module tb_spmul -o tb_spmul \
		-GBUILD=1 -CFLAGS -I$(ROOT)/dv/model +incdir+dv/unit/spmul \
		$(SPMUL_SOURCES) > $(SPMUL_CS_BUILD)/build.log

test-spmul-rd: $(SPMUL_BUILD)/tb_spmul
	$< $(SIM_ARGS)

test-spmul-cs: $(SPMUL_CS_BUILD)/tb_spmul
	$< $(SIM_ARGS)
