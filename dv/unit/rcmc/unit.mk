# lip_rcmc unit test
RCMC_BUILD := $(BUILD_DIR)/unit-rcmc
RCMC_SOURCES := rtl/lip_pkg.sv rtl/if/lip_stream_if.sv rtl/if/lip_pass_if.sv \
	rtl/if/lip_shift_if.sv rtl/if/lip_evt_if.sv -f rtl/common/files.f \
	-f rtl/rcmc/files.f -f rtl/rcmc/chk.f dv/unit/rcmc/tb_rcmc.sv
RCMC_DEPS := $(wildcard rtl/lip_pkg.sv rtl/if/*.sv rtl/common/*.sv rtl/tables/lip_interp_pkg.sv \
	rtl/rcmc/* dv/unit/rcmc/* dv/model/lip_fp.* dv/model/lip_interp_table.h)

.PHONY: test-rcmc
UNIT_TESTS += test-rcmc

$(RCMC_BUILD)/Vtb_rcmc: $(RCMC_DEPS)
	@mkdir -p $(RCMC_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --top-module tb_rcmc --Mdir $(RCMC_BUILD)/obj -o ../Vtb_rcmc \
		-CFLAGS -I$(ROOT)/dv/model $(RCMC_SOURCES) \
		$(ROOT)/dv/unit/rcmc/rcmc_ref.c $(ROOT)/dv/model/lip_fp.c > $(RCMC_BUILD)/build.log

test-rcmc: $(RCMC_BUILD)/Vtb_rcmc
	cd $(RCMC_BUILD) && ./Vtb_rcmc $(SIM_ARGS) $(if $(SLOW),+slow)
