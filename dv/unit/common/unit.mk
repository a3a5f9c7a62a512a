# Common primitives: binary32 operators against the C model, FIFOs and skid
# buffers, and the RAM wrappers with and without the ASAP7 macro tiling
COMMON_BUILD := $(BUILD_DIR)/unit-common
COMMON_RTL := rtl/lip_pkg.sv -f rtl/common/files.f

.PHONY: test-common
UNIT_TESTS += test-common

test-common:
	@mkdir -p $(COMMON_BUILD)/fp $(COMMON_BUILD)/queue $(COMMON_BUILD)/ram $(COMMON_BUILD)/ram_asap7
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(COMMON_BUILD)/fp --top-module tb_fp -o tb_fp \
		-CFLAGS -I$(ROOT)/dv/model $(COMMON_RTL) dv/unit/common/tb_fp.sv \
		dv/unit/common/fp_dpi.c dv/model/lip_fp.c > $(COMMON_BUILD)/fp/build.log
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(COMMON_BUILD)/queue --top-module tb_queue -o tb_queue \
		$(COMMON_RTL) dv/unit/common/tb_queue.sv > $(COMMON_BUILD)/queue/build.log
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(COMMON_BUILD)/ram --top-module tb_ram -o tb_ram \
		$(COMMON_RTL) dv/unit/common/tb_ram.sv > $(COMMON_BUILD)/ram/build.log
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(COMMON_BUILD)/ram_asap7 --top-module tb_ram -o tb_ram \
		+define+LIP_ASAP7 $(COMMON_RTL) -f rtl/common/macro_models/files.f \
		dv/unit/common/tb_ram.sv > $(COMMON_BUILD)/ram_asap7/build.log
	$(COMMON_BUILD)/fp/tb_fp $(SIM_ARGS)
	$(COMMON_BUILD)/queue/tb_queue $(SIM_ARGS)
	$(COMMON_BUILD)/ram/tb_ram $(SIM_ARGS)
	$(COMMON_BUILD)/ram_asap7/tb_ram $(SIM_ARGS)
