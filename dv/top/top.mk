# Top-level testbench: one Verilator build, one target per test
TB_BUILD := $(BUILD_DIR)/tb
TB_BIN := $(TB_BUILD)/Vtb_top
TB_SV := $(addprefix dv/top/,tb_pkg.sv tb_apb.sv tb_axi_mem.sv tb_digitizer.sv tb_top.sv)
TB_C := $(addprefix dv/top/,tb_mem.c tb_regs.c tb_model.c tb_scene.c tb_ingest.c tb_cs.c)
TB_MODEL_C := $(filter-out %_test.c %_check.c,$(wildcard dv/model/*.c))
TB_LIB := $(TB_BUILD)/libtb.a

# By default Verilator concatenates its output into one file per build job,
# and gcc then spends minutes on each of a few huge files while the other
# cores idle. With --output-groups 0 every split file is compiled on its own,
# which also takes about a third less CPU time in all.
TB_OUTPUT_GROUPS := --output-groups 0

# Verilator's slow code only constructs and settles the model, so plain builds
# compile it at -O0 to save build time and keep the per-cycle code at -O2. The
# optimization level then goes through OPT_* and not through CFLAGS, because
# CFLAGS come last and would override OPT_SLOW.
# With COVERAGE=1 these two testbenches stay plain unless COV_TOP_ALL=1 (see
# dv/coverage/coverage.mk), which adds its cover points to VFLAGS_SIM later.
ifeq ($(COVERAGE)$(COV_TOP_ALL),11)
TB_VFLAGS = $(VFLAGS_SIM) $(TB_OUTPUT_GROUPS)
else
TB_VFLAGS := $(subst -CFLAGS -O2,,$(VFLAGS_PLAIN)) $(TB_OUTPUT_GROUPS) \
	-MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0
endif

# The testbench binaries are rebuilt when their own flags change
TB_STAMP := $(BUILD_DIR)/tb-flags
TB_KEY := $(subst -j $(JOBS),,$(TB_VFLAGS))
$(shell mkdir -p $(BUILD_DIR) && { echo '$(TB_KEY)' | cmp -s - $(TB_STAMP) || echo '$(TB_KEY)' > $(TB_STAMP); })

TB_DEPS := $(TB_SV) $(wildcard dv/top/*.svh) $(TB_LIB) $(UNIT_DEPS) $(TB_STAMP)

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

# The acceptance runs are 2,048 x 2,048, about eleven million cycles each, so
# they run in parallel under make -j. The point scene is timed and measured in
# one run, whose log test-top-point2k and test-top-rate both read. The log is
# remade whenever the testbench binary changes.
TB_POINT_LOG := $(TB_BUILD)/point2k.log

# Verilator's own make does not relink when only libtb.a changed, so each
# binary is removed before its build
$(TB_BIN): $(TB_DEPS)
	@mkdir -p $(TB_BUILD)
	@rm -f $@
	$(VERILATOR) $(TB_VFLAGS) --timescale 1ns/1ps --top-module tb_top -GBuild=0 -Mdir $(TB_BUILD)/obj -o $(TB_BIN) \
		-Idv/top -f rtl/rd.f $(TB_SV) $(TB_LIB) -LDFLAGS -lm

# The CS build shares the testbench, with lip_top's BUILD set from here
TB_CS_BUILD := $(BUILD_DIR)/tb_cs
TB_CS_BIN := $(TB_CS_BUILD)/Vtb_top
TB_CS_LIST := $(if $(wildcard rtl/cs.f),rtl/cs.f,rtl/rd.f)

$(TB_CS_BIN): $(TB_DEPS)
	@mkdir -p $(TB_CS_BUILD)
	@rm -f $@
	$(VERILATOR) $(TB_VFLAGS) --timescale 1ns/1ps --top-module tb_top -GBuild=1 -Mdir $(TB_CS_BUILD)/obj -o $(TB_CS_BIN) \
		-Idv/top -f $(TB_CS_LIST) $(TB_SV) $(TB_LIB) -LDFLAGS -lm

# Every top-level run prints its wall and CPU time after its log
tb_time = TIMEFORMAT='$(1): %R s wall, %U s user, %S s sys' && time

# name, seed, extra plusargs
define TB_TEST
.PHONY: test-top-$(1)
TOP_TESTS += test-top-$(1)
test-top-$(1): $(TB_BIN)
	cd $(TB_BUILD) && set -o pipefail && $(call tb_time,test-top-$(1)) \
		$(TB_BIN) $(SIM_ARGS) +verilator+seed+$(2) +test=$(1) +seed=$(2) $(3) | tee $(1).log
	@grep -q "^$(1): [1-9][0-9]* passed, 0 failed" $(TB_BUILD)/$(1).log \
		|| { echo "test-top-$(1): no passing summary line"; exit 1; }
endef

$(eval $(call TB_TEST,regs,11))
$(eval $(call TB_TEST,ingest,12))
$(eval $(call TB_TEST,chain,13))
$(eval $(call TB_TEST,preload,14))
$(eval $(call TB_TEST,random2k,19))
$(eval $(call TB_TEST,queue,16))
$(eval $(call TB_TEST,reset,17))
$(eval $(call TB_TEST,edge,20))
$(eval $(call TB_TEST,centroid-high,21))
$(eval $(call TB_TEST,centroid-low,22))
$(eval $(call TB_TEST,saturate,23))

# The simulation never fails this rule, so both readers get to judge its log
$(TB_POINT_LOG): $(TB_BIN)
	cd $(TB_BUILD) && rm -f point2k.log point2k.rc && \
		{ $(call tb_time,test-top-point2k) $(TB_BIN) $(SIM_ARGS) +verilator+seed+18 +test=point2k +seed=18 > point2k.log 2>&1; \
		echo $$? > point2k.rc; }

.PHONY: test-top-point2k test-top-rate
TOP_TESTS += test-top-point2k test-top-rate
test-top-point2k: $(TB_POINT_LOG)
	@grep -v "^rate:" $<
	@test "$$(cat $(TB_BUILD)/point2k.rc)" = 0 && grep -q "^point2k: [1-9][0-9]* passed, 0 failed" $<

test-top-rate: $(TB_POINT_LOG)
	@grep -E "^rate:|cycles/s" $<
	@grep -q "^rate: [1-9][0-9]* passed, 0 failed" $<

# Known-failing targets run in sub-makes, which must not start the shared run twice
known-failing: $(TB_POINT_LOG)

$(eval $(call TB_TEST,stats,21))
$(eval $(call TB_TEST,sizes,22))
$(eval $(call TB_TEST,read_error,23))
$(eval $(call TB_TEST,abort_reads,24))
$(eval $(call TB_TEST,power3x5,26))
$(eval $(call TB_TEST,power8x8,27))
$(eval $(call TB_TEST,power1x1,28))
$(eval $(call TB_TEST,power8x1,29))
$(eval $(call TB_TEST,power1x8,30))
$(eval $(call TB_TEST,update_pass,31))
$(eval $(call TB_TEST,regmap,40))
$(eval $(call TB_TEST,enable_edge,41))
$(eval $(call TB_TEST,disable_pulse,42))
$(eval $(call TB_TEST,update_start,43))
$(eval $(call TB_TEST,release_raw_end,44))
$(eval $(call TB_TEST,job_end,45))
$(eval $(call TB_TEST,write_meet,46))

# The 16,384-point job after a 1,024-point one takes too long for make test,
# which runs the same sequence up to 4,096 points (test-top-sizes)
LARGE_LOG2 ?= 14
.PHONY: test-top-large
test-top-large: $(TB_BIN)
	cd $(TB_BUILD) && set -o pipefail && $(call tb_time,$@) \
		$(TB_BIN) $(SIM_ARGS) +verilator+seed+25 +test=large +seed=25 +large=$(LARGE_LOG2) | tee large.log
	@grep -q "^large: [1-9][0-9]* passed, 0 failed" $(TB_BUILD)/large.log \
		|| { echo "test-top-large: no passing summary line"; exit 1; }

# Both digitizers streaming without pause through a whole 1,024 x 1,024 job,
# which prints the cycles of each pass and has no rate limit. It runs outside
# make test to keep CI time down.
.PHONY: test-top-collect test-top-cs_collect
test-top-collect: $(TB_BIN)
	cd $(TB_BUILD) && set -o pipefail && $(call tb_time,$@) \
		$(TB_BIN) $(SIM_ARGS) +verilator+seed+90 +test=collect +seed=90 | tee collect.log
	@grep -q "^collect: [1-9][0-9]* passed, 0 failed" $(TB_BUILD)/collect.log \
		|| { echo "test-top-collect: no passing summary line"; exit 1; }

test-top-cs_collect: $(TB_CS_BIN)
	cd $(TB_CS_BUILD) && set -o pipefail && $(call tb_time,$@) \
		$(TB_CS_BIN) $(SIM_ARGS) +verilator+seed+91 +test=cs_collect +seed=91 | tee cs_collect.log
	@grep -q "^cs_collect: [1-9][0-9]* passed, 0 failed" $(TB_CS_BUILD)/cs_collect.log \
		|| { echo "test-top-cs_collect: no passing summary line"; exit 1; }

# name, seed, extra plusargs, on the CS build
define TB_CS_TEST
.PHONY: test-top-$(1)
TOP_TESTS += test-top-$(1)
test-top-$(1): $(TB_CS_BIN)
	cd $(TB_CS_BUILD) && set -o pipefail && $(call tb_time,test-top-$(1)) \
		$(TB_CS_BIN) $(SIM_ARGS) +verilator+seed+$(2) +test=$(1) +seed=$(2) $(3) | tee $(1).log
	@grep -q "^$(1): [1-9][0-9]* passed, 0 failed" $(TB_CS_BUILD)/$(1).log \
		|| { echo "test-top-$(1): no passing summary line"; exit 1; }
endef

$(eval $(call TB_CS_TEST,cs_ingest,21))
$(eval $(call TB_CS_TEST,cs_chain,22))
$(eval $(call TB_CS_TEST,cs_preload,23))
$(eval $(call TB_CS_TEST,cs_point2k,24))
$(eval $(call TB_CS_TEST,cs_random2k,25))
$(eval $(call TB_CS_TEST,cs_abort,26))
$(eval $(call TB_CS_TEST,cs_mode,27))
$(eval $(call TB_CS_TEST,cs_update,28))
$(eval $(call TB_CS_TEST,cs_write_error,29))
$(eval $(call TB_CS_TEST,cs_reset,30))
$(eval $(call TB_CS_TEST,cs_disable,31))
$(eval $(call TB_CS_TEST,cs_abort_passes,32))
$(eval $(call TB_CS_TEST,cs_queue,33))
$(eval $(call TB_CS_TEST,cs_submit_group,34))
$(eval $(call TB_CS_TEST,cs_regmap,50))
$(eval $(call TB_CS_TEST,cs_enable_edge,51))
$(eval $(call TB_CS_TEST,cs_update_start,52))
$(eval $(call TB_CS_TEST,cs_release_raw_end,53))
$(eval $(call TB_CS_TEST,cs_job_end,54))

# Job queue: records, copies into the queue slots and pass-start loads
$(eval $(call TB_TEST,nine_records,47))
$(eval $(call TB_TEST,record_full,48))
$(eval $(call TB_TEST,submit_empty,49))
$(eval $(call TB_TEST,update_grant,56))
$(eval $(call TB_TEST,abort_load,57))
$(eval $(call TB_TEST,copy_wait,58))
$(eval $(call TB_TEST,reset_copy,59))
$(eval $(call TB_CS_TEST,cs_nine_records,67))
$(eval $(call TB_CS_TEST,cs_record_full,68))
$(eval $(call TB_CS_TEST,cs_submit_empty,69))
$(eval $(call TB_CS_TEST,cs_update_grant,76))
$(eval $(call TB_CS_TEST,cs_abort_load,77))
$(eval $(call TB_CS_TEST,cs_copy_wait,78))
$(eval $(call TB_CS_TEST,cs_reset_copy,79))

# ABORT of a first load with two jobs of its channel queued behind it
$(eval $(call TB_TEST,abort_queue,61))
$(eval $(call TB_CS_TEST,cs_abort_queue,81))

# Write errors of the passes, non-finite output and the generated range chirp
$(eval $(call TB_TEST,pass_write_error,62))
$(eval $(call TB_CS_TEST,cs_pass_write_error,82))
$(eval $(call TB_TEST,nonfinite,63))
$(eval $(call TB_CS_TEST,cs_nonfinite,83))
$(eval $(call TB_TEST,chain_generated,64))
$(eval $(call TB_TEST,flagged_slots,65))
$(eval $(call TB_CS_TEST,cs_flagged_slots,85))

# ABORT in the output pass, QUIESCE in every pass of a model job, and DONE_POP
# at a job end with the record store full
$(eval $(call TB_TEST,abort_output,86))
$(eval $(call TB_TEST,quiesce_passes,87))
$(eval $(call TB_TEST,pop_end,88))

# Power jobs stopped in the output pass by ABORT or an error response, and a
# one-cycle reset with the ingest counters non-zero
$(eval $(call TB_TEST,stop_power,93))
$(eval $(call TB_CS_TEST,cs_stop_power,94))
$(eval $(call TB_TEST,reset_counters,95))
$(eval $(call TB_CS_TEST,cs_reset_counters,97))

# Ring geometry written while a cut pulse is finished, and ENABLE written 0
# and 1 while a channel pads a short pulse
$(eval $(call TB_TEST,cut_geometry,93))
$(eval $(call TB_CS_TEST,cs_cut_geometry,95))
$(eval $(call TB_TEST,enable_toggle,94))
$(eval $(call TB_CS_TEST,cs_enable_toggle,96))

# Random cuts, toggles and geometry writes on both channels. Longer probes
# run outside CI with a larger +cut_trials and other seeds.
$(eval $(call TB_TEST,cut_random,97,+cut_trials=100))
$(eval $(call TB_CS_TEST,cs_cut_random,98,+cut_trials=30))

# Random soak of the job queue on both channels
$(eval $(call TB_TEST,soak,60,+soak_cycles=2000000))
$(eval $(call TB_CS_TEST,cs_soak,80,+soak_cycles=2000000))

.PHONY: tb tb-cs
tb: $(TB_BIN)
tb-cs: $(TB_CS_BIN)

# The longest runs, which CI starts first
TOP_LONG_TESTS := test-top-point2k test-top-random2k test-top-cs_point2k test-top-cs_random2k \
	test-top-sizes
