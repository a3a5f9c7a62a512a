# Reference model: self-test and the NumPy check of the float64 path
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -ffp-contract=off -Idv/model

# Library sources, also compiled into the top-level testbench
LIP_MODEL_SOURCES := $(addprefix dv/model/,lip_fp.c lip_fft.c lip_model.c \
	lip_phase.c lip_rcmc.c lip_geometry.c lip_scene.c lip_measure.c \
	lip_ingest.c lip_format.c lip_cs.c lip_cs_scene.c)
LIP_MODEL_HEADERS := $(wildcard dv/model/*.h)

.PHONY: test-model
UNIT_TESTS += test-model

$(MODEL_BUILD)/model_test: dv/model/lip_model_test.c $(LIP_MODEL_SOURCES) $(LIP_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(LIP_MODEL_SOURCES) -lm

$(MODEL_BUILD)/model_check: dv/model/lip_model_check.c $(LIP_MODEL_SOURCES) $(LIP_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(LIP_MODEL_SOURCES) -lm

test-model: $(MODEL_BUILD)/model_test $(MODEL_BUILD)/model_check $(MODEL_BUILD)/cs_check
	$(MODEL_BUILD)/model_test
	python3 dv/model/check_model.py $(MODEL_BUILD)
	$(MODEL_BUILD)/cs_check $(MODEL_BUILD)
	python3 dv/model/check_cs.py $(MODEL_BUILD)

# CS model: self-test and the point-target runs that check_cs.py reads
$(MODEL_BUILD)/cs_check: dv/model/lip_cs_check.c $(LIP_MODEL_SOURCES) $(LIP_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(LIP_MODEL_SOURCES) -lm
