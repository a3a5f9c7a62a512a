# lip_rcmc unit test
RCMC_BUILD := $(BUILD_DIR)/unit-rcmc
RCMC_SOURCES := rtl/lip_pkg.sv rtl/if/lip_stream_if.sv rtl/if/lip_pass_if.sv \
	rtl/if/lip_shift_if.sv rtl/if/lip_evt_if.sv -f rtl/common/files.f \
	-f rtl/rcmc/files.f -f rtl/rcmc/chk.f dv/unit/rcmc/tb_rcmc.sv

.PHONY: build-rcmc test-rcmc
UNIT_TESTS += test-rcmc
RCMC_BINS := $(RCMC_BUILD)/Vtb_rcmc
UNIT_BINS += $(RCMC_BINS)
build-rcmc: $(RCMC_BINS)

$(RCMC_BUILD)/Vtb_rcmc: $(UNIT_DEPS) $(wildcard dv/unit/rcmc/*)
	@mkdir -p $(RCMC_BUILD)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_rcmc --Mdir $(RCMC_BUILD)/obj -o ../Vtb_rcmc \
		-CFLAGS -I$(ROOT)/dv/model $(RCMC_SOURCES) \
		$(ROOT)/dv/unit/rcmc/rcmc_ref.c $(ROOT)/dv/model/lip_fp.c > $(RCMC_BUILD)/build.log

test-rcmc: $(RCMC_BUILD)/Vtb_rcmc
	cd $(RCMC_BUILD) && ./Vtb_rcmc $(SIM_ARGS) $(if $(SLOW),+slow)
