# Common primitives: binary32 operators against the C model, FIFOs and skid
# buffers, and the RAM wrappers with and without the ASAP7 macro tiling
COMMON_BUILD := $(BUILD_DIR)/unit-common
COMMON_RTL := rtl/lip_pkg.sv -f rtl/common/files.f
COMMON_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/common/*)
COMMON_BINS := $(addprefix $(COMMON_BUILD)/,fp/tb_fp queue/tb_queue ram/tb_ram ram_asap7/tb_ram)

COMMON_PARTS := fp queue ram ram_asap7

.PHONY: build-common test-common $(COMMON_PARTS:%=build-common-%) $(COMMON_PARTS:%=test-common-%)
UNIT_TESTS += test-common
UNIT_BINS += $(COMMON_BINS)
build-common: $(COMMON_BINS)
build-common-fp: $(COMMON_BUILD)/fp/tb_fp
build-common-queue: $(COMMON_BUILD)/queue/tb_queue
build-common-ram: $(COMMON_BUILD)/ram/tb_ram
build-common-ram_asap7: $(COMMON_BUILD)/ram_asap7/tb_ram

$(COMMON_BUILD)/fp/tb_fp: $(COMMON_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(@D) --top-module tb_fp -o tb_fp \
		-CFLAGS -I$(ROOT)/dv/model $(COMMON_RTL) dv/unit/common/tb_fp.sv \
		dv/unit/common/fp_dpi.c dv/model/lip_fp.c > $(@D)/build.log

$(COMMON_BUILD)/queue/tb_queue: $(COMMON_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(@D) --top-module tb_queue -o tb_queue \
		$(COMMON_RTL) dv/unit/common/tb_queue.sv > $(@D)/build.log

$(COMMON_BUILD)/ram/tb_ram: $(COMMON_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(@D) --top-module tb_ram -o tb_ram \
		$(COMMON_RTL) dv/unit/common/tb_ram.sv > $(@D)/build.log

$(COMMON_BUILD)/ram_asap7/tb_ram: $(COMMON_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Mdir $(@D) --top-module tb_ram -o tb_ram \
		+define+LIP_ASAP7 $(COMMON_RTL) -f rtl/common/macro_models/files.f \
		dv/unit/common/tb_ram.sv > $(@D)/build.log

test-common: $(COMMON_PARTS:%=test-common-%)

test-common-fp: $(COMMON_BUILD)/fp/tb_fp
	$< $(SIM_ARGS)

test-common-queue: $(COMMON_BUILD)/queue/tb_queue
	$< $(SIM_ARGS)

test-common-ram: $(COMMON_BUILD)/ram/tb_ram
	$< $(SIM_ARGS)

test-common-ram_asap7: $(COMMON_BUILD)/ram_asap7/tb_ram
	$< $(SIM_ARGS)
