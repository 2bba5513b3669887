# FFT correlator unit testbench, with the testbench stand-in for the FFT
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk

SEED ?= 1
OUT := $(BUILD_DIR)/fft_corr
ifeq ($(BUILD_DIR),)
OUT := $(ROOT)/build/fft_corr
endif
SOURCES := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_acq_pkg.sv $(ROOT)/rtl/jsh_fft_corr_pkg.sv \
	$(ROOT)/rtl/common/jsh_sync_fifo.sv $(ROOT)/rtl/common/jsh_ram_1r1w.sv \
	$(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f)) \
	$(ROOT)/rtl/jsh_fft_corr_code.sv $(ROOT)/rtl/jsh_fft_corr_phase_rom.sv $(ROOT)/rtl/jsh_fft_corr_mul.sv \
	$(ROOT)/rtl/jsh_fft_corr_acc.sv $(ROOT)/rtl/jsh_fft_corr_peak.sv $(ROOT)/rtl/jsh_fft_corr_merge.sv \
	$(ROOT)/rtl/jsh_fft_corr_writer.sv $(ROOT)/rtl/jsh_fft_corr.sv fft_model.sv tb_fft_corr.sv

CASES := found between two cfar_pass cfar_fail layout error
PLUSARGS_error := +error_burst=1
PLUSARGS_layout := +ready=60 +latency=40

.PHONY: $(CASES)

$(CASES):
	mkdir -p $(OUT)
	python3 fft_corr_case.py gen $@ $(OUT)
	$(call sim_run,$(SOURCES) +case=$(OUT)/$@.case +dump=$(OUT)/$@.dump $(PLUSARGS_$@),tb_fft_corr,$(SEED))
	python3 fft_corr_case.py check $@ $(OUT)
