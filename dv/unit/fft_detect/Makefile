# FFT correlator: make model_check, detect_short, detect

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/fft_detect
HERE := dv/unit/fft_detect
SCRIPTS := $(ROOT)/dv/scripts
TRIALS ?= 8
JOBS ?= 2

include $(ROOT)/tools/tools.mk

SIM_FLAGS += --timescale 1ns/1ps
MODEL_SRC := rtl/jsh_pkg.sv -f dv/model/model.f +incdir+$(HERE)

.PHONY: trials model_check detect_short detect

trials:
	mkdir -p $(WORK)
	cd $(SCRIPTS) && python3 acq_detect.py --seed 5 --export $(WORK)/trials --export-count $(TRIALS)

# Reference model against the NumPy correlator, every record word
model_check: trials
	cd $(ROOT) && $(call sim_run,$(MODEL_SRC) $(HERE)/tb_acq_model.sv \
	  +TRIALS_DIR=$(WORK)/trials +TRIALS=$(TRIALS),tb_acq_model,1)

# Detection statistics of the fixed-point arithmetic (NumPy, checked by model_check)
detect_short:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 2 --cn0 36 37 38 39 --trials 60 --noise-trials 60 \
	  --jobs $(JOBS) --verdict

detect:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --trials 400 --noise-trials 3000 \
	  --jobs $(JOBS) --verdict
