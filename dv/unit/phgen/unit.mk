# lip_phgen unit test, RD and CS builds
PHGEN_BUILD := $(BUILD_DIR)/unit-phgen
PHGEN_CS_BUILD := $(BUILD_DIR)/unit-phgen-cs
PHGEN_SOURCES := rtl/lip_pkg.sv rtl/tables/lip_sincos_pkg.sv \
	rtl/if/lip_stream_if.sv rtl/if/lip_phasor_if.sv rtl/if/lip_shift_if.sv rtl/if/lip_pass_if.sv \
	-f rtl/common/files.f -f rtl/phgen/files.f dv/unit/phgen/tb_phgen.sv \
	dv/unit/phgen/phgen_ref.c dv/unit/phgen/phgen_cs_ref.c dv/model/lip_fp.c
PHGEN_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/phgen/*)

.PHONY: build-phgen test-phgen build-phgen-rd build-phgen-cs test-phgen-rd test-phgen-cs
UNIT_TESTS += test-phgen
PHGEN_BINS := $(PHGEN_BUILD)/tb_phgen $(PHGEN_CS_BUILD)/tb_phgen
UNIT_BINS += $(PHGEN_BINS)
build-phgen: $(PHGEN_BINS)
build-phgen-rd: $(PHGEN_BUILD)/tb_phgen
build-phgen-cs: $(PHGEN_CS_BUILD)/tb_phgen
test-phgen: test-phgen-rd test-phgen-cs

$(PHGEN_BUILD)/tb_phgen: $(PHGEN_DEPS)
	@mkdir -p $(PHGEN_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(PHGEN_BUILD) --top-module tb_phgen -o tb_phgen \
		-CFLAGS -I$(ROOT)/dv/model +incdir+dv/unit/phgen \
		$(PHGEN_SOURCES) > $(PHGEN_BUILD)/build.log

$(PHGEN_CS_BUILD)/tb_phgen: $(PHGEN_DEPS)
	@mkdir -p $(PHGEN_CS_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(PHGEN_CS_BUILD) --top-module tb_phgen -o tb_phgen \
		-GBUILD=1 -CFLAGS -I$(ROOT)/dv/model +incdir+dv/unit/phgen \
		$(PHGEN_SOURCES) > $(PHGEN_CS_BUILD)/build.log

test-phgen-rd: $(PHGEN_BUILD)/tb_phgen
	$< $(SIM_ARGS) $(if $(SLOW),+slow)

test-phgen-cs: $(PHGEN_CS_BUILD)/tb_phgen
	$< $(SIM_ARGS)
