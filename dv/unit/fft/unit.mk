# lip_fft unit test against the C reference model
FFT_BUILD := $(BUILD_DIR)/unit-fft
FFT_SOURCES := rtl/lip_pkg.sv -f rtl/tables/files.f rtl/if/lip_stream_if.sv \
	-f rtl/common/files.f -f rtl/fft/files.f dv/unit/fft/tb_fft.sv
FFT_C := dv/unit/fft/fft_dpi.c dv/model/lip_fft.c dv/model/lip_fp.c
FFT_DEPS := $(UNIT_DEPS) $(wildcard dv/unit/fft/*) $(FFT_BUILD)/libfftref.a

.PHONY: build-fft test-fft
UNIT_TESTS += test-fft
FFT_BINS := $(FFT_BUILD)/Vtb_fft
UNIT_BINS += $(FFT_BINS)
build-fft: $(FFT_BINS)

# The model is C, and Verilator would build it as C++
$(FFT_BUILD)/libfftref.a: $(FFT_C) $(wildcard dv/model/*.h)
	@mkdir -p $(FFT_BUILD)/ref
	for f in $(FFT_C); do \
		gcc -O2 -std=c99 -ffp-contract=off -Idv/model -c $$f -o $(FFT_BUILD)/ref/$$(basename $$f .c).o || exit 1; \
	done
	ar rcs $@ $(FFT_BUILD)/ref/*.o

# The 16,384-point transforms run long enough for -O1 to pay for itself
$(FFT_BUILD)/Vtb_fft: $(FFT_DEPS)
	$(VERILATOR) $(VFLAGS_UNIT) -CFLAGS -O1 --top-module tb_fft --Mdir $(FFT_BUILD)/obj -o ../Vtb_fft \
		$(FFT_SOURCES) $(FFT_BUILD)/libfftref.a -LDFLAGS -lm

test-fft: $(FFT_BUILD)/Vtb_fft
	cd $(FFT_BUILD) && ./Vtb_fft $(SIM_ARGS) $(if $(SLOW),+slow=1)
