# FFT correlator unit testbench
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/verilator.mk
include $(ROOT)/dv/unit/lib/lib.mk

SEED ?= 1
OUT := $(BUILD_DIR)/fft_corr
ifeq ($(BUILD_DIR),)
OUT := $(ROOT)/build/fft_corr
endif
RTL := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_acq_pkg.sv $(ROOT)/rtl/jsh_fft_corr_pkg.sv \
	$(ROOT)/rtl/common/jsh_reset_seen.sv $(ROOT)/rtl/common/jsh_sync_fifo.sv $(ROOT)/rtl/common/jsh_ram_1r1w.sv \
	$(ROOT)/rtl/jsh_fft_corr_code_rom.sv $(ROOT)/rtl/jsh_fft_corr_code.sv $(ROOT)/rtl/jsh_fft_corr_phase_rom.sv $(ROOT)/rtl/jsh_fft_corr_mul.sv \
	$(ROOT)/rtl/jsh_fft_corr_acc.sv $(ROOT)/rtl/jsh_fft_corr_peak.sv $(ROOT)/rtl/jsh_fft_corr_merge.sv \
	$(ROOT)/rtl/jsh_fft_corr_writer.sv $(ROOT)/rtl/jsh_fft_corr.sv \
	$(ROOT)/rtl/jsh_fft_twiddle_rom.sv $(ROOT)/rtl/jsh_fft_bf.sv $(ROOT)/rtl/jsh_fft_twiddle.sv $(ROOT)/rtl/jsh_fft.sv
MACRO_MODELS := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f))
SOURCES := $(RTL) $(MACRO_MODELS) $(UNIT_LIB) tb_fft_corr.sv

CASES := found noise_free between two apart edges stall reset reset_one random_start cfar_pass cfar_fail layout error near budget strong full_scale
PLUSARGS_error := +error_burst=1
# Core reset during the second slot, after the first record is written
PLUSARGS_reset := +reset_at=70000
# The same with the reset low at one clock edge
PLUSARGS_reset_one := +reset_at=70000 +reset_cycles=1
PLUSARGS_layout := +ready=60 +latency=40
# The first record address waits 20,000 cycles while one-row slots keep coming
PLUSARGS_stall := +aw_stall=20000
# Every flop and memory of the correlator, its FFTs included, starts from a random
# two-state value
RANDOM_MODULES := jsh_fft_corr jsh_fft_corr_code jsh_fft_corr_mul jsh_fft_corr_acc jsh_fft_corr_peak \
	jsh_fft_corr_merge jsh_fft_corr_writer jsh_sync_fifo jsh_fft jsh_fft_bf jsh_fft_twiddle jsh_reset_seen
PLUSARGS_random_start := $(call sim_random_start,$(SEED),$(RANDOM_MODULES))
# The front needs about 0.15 ms to resample the first slot
PLUSARGS_budget := +first_slot=50000

.PHONY: $(CASES) lint verilator

# The same testbench built by Verilator, which the coverage runs will use
VWORK := $(OUT)/verilator
verilator:
	mkdir -p $(VWORK)
	python3 fft_corr_case.py gen found $(VWORK)
	$(VERILATOR_TB) --timescale 1ns/1ps \
	  --top-module tb_fft_corr -Mdir $(VWORK)/obj -j 2 $(SOURCES) > $(VWORK)/build.log 2>&1 \
	  || { tail -20 $(VWORK)/build.log; echo "FAIL verilator: build"; exit 1; }
	$(VWORK)/obj/Vtb_fft_corr +case=$(VWORK)/found.case +dump=$(VWORK)/found.dump +verilator+seed+1 \
	  || { echo "FAIL verilator: simulation ended with an error"; exit 1; }
	python3 fft_corr_case.py check found $(VWORK)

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
