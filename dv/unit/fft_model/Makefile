# jsh_fft against the reference model: make fft (every configuration below)

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
HERE := dv/unit/fft_model
SEEDS ?= 1 2

include $(ROOT)/tools/tools.mk

SIM_FLAGS += --timescale 1ns/1ps
RTL := rtl/jsh_pkg.sv rtl/jsh_acq_pkg.sv -f rtl/sim_macros.f rtl/common/jsh_ram_1r1w.sv rtl/common/jsh_reset_seen.sv rtl/jsh_fft_twiddle_rom.sv \
  rtl/jsh_fft_bf.sv rtl/jsh_fft_twiddle.sv rtl/jsh_fft.sv
SRC := $(RTL) -f dv/model/model.f $(HERE)/tb_fft.sv

# Inverse, SCALE and the input modulus, each inside the overflow contract
CONFIGS := 0:1023:32750 1:1023:32750 0:1008:2000 1:255:8000 0:0:21 1:0:21

.PHONY: fft

fft:
	cd $(ROOT) && for seed in $(SEEDS); do for config in $(CONFIGS); do \
	  set -- $$(echo $$config | tr ':' ' '); \
	  $(call sim_run,+define+FFT_INVERSE=$$1 +define+FFT_SCALE=$$2 +define+FFT_AMPLITUDE=$$3 \
	    $(SRC),tb_fft,$$seed) || exit 1; \
	done; done
