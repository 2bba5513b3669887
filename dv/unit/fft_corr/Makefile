# FFT correlator unit testbench
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk

SEED ?= 1
OUT := $(BUILD_DIR)/fft_corr
ifeq ($(BUILD_DIR),)
OUT := $(ROOT)/build/fft_corr
endif
RTL := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_acq_pkg.sv $(ROOT)/rtl/jsh_fft_corr_pkg.sv \
	$(ROOT)/rtl/common/jsh_sync_fifo.sv $(ROOT)/rtl/common/jsh_ram_1r1w.sv \
	$(ROOT)/rtl/jsh_fft_corr_code.sv $(ROOT)/rtl/jsh_fft_corr_phase_rom.sv $(ROOT)/rtl/jsh_fft_corr_mul.sv \
	$(ROOT)/rtl/jsh_fft_corr_acc.sv $(ROOT)/rtl/jsh_fft_corr_peak.sv $(ROOT)/rtl/jsh_fft_corr_merge.sv \
	$(ROOT)/rtl/jsh_fft_corr_writer.sv $(ROOT)/rtl/jsh_fft_corr.sv \
	$(ROOT)/rtl/jsh_fft_twiddle_rom.sv $(ROOT)/rtl/jsh_fft_bf.sv $(ROOT)/rtl/jsh_fft_twiddle.sv $(ROOT)/rtl/jsh_fft.sv
MACRO_MODELS := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f))
SOURCES := $(RTL) $(MACRO_MODELS) tb_fft_corr.sv

CASES := found noise_free between two reset cfar_pass cfar_fail layout error budget
PLUSARGS_error := +error_burst=1
# Core reset during the second slot, after the first record is written
PLUSARGS_reset := +reset_at=70000
PLUSARGS_layout := +ready=60 +latency=40
# The front needs about 0.15 ms to resample the first slot
PLUSARGS_budget := +first_slot=50000

.PHONY: $(CASES) lint

# Lint of the correlator with the FFT, and the synthesis check for latches, loops and bad nets
lint:
	for defines in "" "-DJSH_SMALL"; do \
	  verilator --lint-only -Wall --top-module jsh_fft_corr $$defines $(MACRO_MODELS) $(RTL) && \
	  slang --quiet -Werror --top jsh_fft_corr $$defines $(MACRO_MODELS) $(RTL) && \
	  $(call synth_lint,jsh_fft_corr,$$defines $(RTL),$(MACRO_MODELS)) || exit 1; \
	done
	@echo PASS

$(CASES):
	mkdir -p $(OUT)
	python3 fft_corr_case.py gen $@ $(OUT)
	$(call sim_run,$(SOURCES) +case=$(OUT)/$@.case +dump=$(OUT)/$@.dump $(PLUSARGS_$@),tb_fft_corr,$(SEED)) \
	  || { echo "FAIL $@: simulation ended with an error"; exit 1; }
	python3 fft_corr_case.py check $@ $(OUT)
