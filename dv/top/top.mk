# Top-level testbench: one Verilator build, one target per test
TB_BUILD := $(BUILD_DIR)/tb
TB_BIN := $(TB_BUILD)/Vtb_top
TB_SV := $(addprefix dv/top/,tb_pkg.sv tb_apb.sv tb_axi_mem.sv tb_digitizer.sv tb_top.sv)
TB_C := $(addprefix dv/top/,tb_mem.c tb_regs.c tb_model.c tb_cs.c)
TB_MODEL_C := $(filter-out %_test.c %_check.c,$(wildcard dv/model/*.c))
TB_LIB := $(TB_BUILD)/libtb.a
TB_DEPS := $(TB_SV) $(wildcard dv/top/*.svh) $(TB_LIB) \
	$(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f rtl/*/*/*.sv)

# Verilator builds C++, so the C side is compiled on its own. The model must
# round every operation, so contraction into FMA is off.
TB_CC ?= gcc
TB_CFLAGS := -O2 -std=gnu99 -ffp-contract=off $(addprefix -I$(ROOT)/,dv/top dv/model sw) \
	-I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

$(TB_LIB): $(TB_C) $(TB_MODEL_C) $(wildcard dv/top/*.h dv/model/*.h sw/*.h)
	@mkdir -p $(TB_BUILD)/c
	cd $(TB_BUILD)/c && rm -f *.o && \
		$(TB_CC) $(TB_CFLAGS) -c $(addprefix $(ROOT)/,$(TB_C) $(TB_MODEL_C))
	ar rcs $@ $(TB_BUILD)/c/*.o

# The acceptance runs (point2k, random2k and rate) are 2,048 x 2,048, about
# eleven million cycles each, so they run in parallel under make -j.
TB_RATE_ARGS := +size=11

$(TB_BIN): $(TB_DEPS)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ns/1ps --top-module tb_top -GBuild=0 -Mdir $(TB_BUILD)/obj -o $(TB_BIN) \
		-Idv/top -f rtl/rd.f $(TB_SV) $(TB_LIB) -LDFLAGS -lm

# The CS build shares the testbench, with lip_top's BUILD set from here
TB_CS_BUILD := $(BUILD_DIR)/tb_cs
TB_CS_BIN := $(TB_CS_BUILD)/Vtb_top
TB_CS_LIST := $(if $(wildcard rtl/cs.f),rtl/cs.f,rtl/rd.f)

$(TB_CS_BIN): $(TB_DEPS)
	@mkdir -p $(TB_CS_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ns/1ps --top-module tb_top -GBuild=1 -Mdir $(TB_CS_BUILD)/obj -o $(TB_CS_BIN) \
		-Idv/top -f $(TB_CS_LIST) $(TB_SV) $(TB_LIB) -LDFLAGS -lm

# name, seed, extra plusargs
define TB_TEST
.PHONY: test-top-$(1)
TOP_TESTS += test-top-$(1)
test-top-$(1): $(TB_BIN)
	cd $(TB_BUILD) && set -o pipefail && \
		$(TB_BIN) $(SIM_ARGS) +verilator+seed+$(2) +test=$(1) +seed=$(2) $(3) | tee $(1).log
endef

$(eval $(call TB_TEST,regs,11))
$(eval $(call TB_TEST,ingest,12))
$(eval $(call TB_TEST,chain,13))
$(eval $(call TB_TEST,preload,14))
$(eval $(call TB_TEST,rate,15,$(TB_RATE_ARGS)))
$(eval $(call TB_TEST,point2k,18))
$(eval $(call TB_TEST,random2k,19))
$(eval $(call TB_TEST,queue,16))
$(eval $(call TB_TEST,reset,17))

# name, seed, extra plusargs, on the CS build
define TB_CS_TEST
.PHONY: test-top-$(1)
TOP_TESTS += test-top-$(1)
test-top-$(1): $(TB_CS_BIN)
	cd $(TB_CS_BUILD) && set -o pipefail && \
		$(TB_CS_BIN) $(SIM_ARGS) +verilator+seed+$(2) +test=$(1) +seed=$(2) $(3) | tee $(1).log
endef

$(eval $(call TB_CS_TEST,cs_ingest,21))
$(eval $(call TB_CS_TEST,cs_chain,22))
$(eval $(call TB_CS_TEST,cs_preload,23))
$(eval $(call TB_CS_TEST,cs_point2k,24))
$(eval $(call TB_CS_TEST,cs_random2k,25))
$(eval $(call TB_CS_TEST,cs_abort,26))
$(eval $(call TB_CS_TEST,cs_mode,27))
$(eval $(call TB_CS_TEST,cs_update,28))

.PHONY: tb tb-cs
tb: $(TB_BIN)
tb-cs: $(TB_CS_BIN)
