# FFT correlator: make model_check, chain, detect_short, detect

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

.PHONY: trials model_check chain detect_short detect

trials:
	mkdir -p $(WORK)
	cd $(SCRIPTS) && python3 acq_detect.py --seed 5 --export $(WORK)/trials --export-count $(TRIALS)

# Reference model against the NumPy correlator, every record word
model_check: trials
	cd $(ROOT) && $(call sim_run,$(MODEL_SRC) $(HERE)/tb_acq_model.sv \
	  +TRIALS_DIR=$(WORK)/trials +TRIALS=$(TRIALS),tb_acq_model,1)

# Front model against the NumPy front, and a search against the truth, at three rates
CHAIN_CASES := 8000000:0x02666666:13 16368000:0xFF0A3D71:14 40000000:0x00A3D70A:15

chain:
	for case in $(CHAIN_CASES); do \
	  set -- $$(echo $$case | tr ':' ' '); \
	  echo "rate $$1, slot word $$2, shift $$3"; \
	  (cd $(SCRIPTS) && python3 acq_front.py --rate-hz $$1 --slot-word $$2 --shift $$3 --seed $$3 \
	    -o $(WORK)/chain_$$1) || exit 1; \
	  (cd $(ROOT) && $(call sim_run,$(MODEL_SRC) $(HERE)/tb_acq_chain.sv \
	    +CHAIN_DIR=$(WORK)/chain_$$1,tb_acq_chain,1)) || exit 1; \
	done

# Detection statistics of the fixed-point arithmetic (NumPy, checked by model_check)
detect_short:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 2 --cn0 36 37 38 39 --trials 60 --noise-trials 60 \
	  --jobs $(JOBS) --verdict

detect:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --trials 400 --noise-trials 3000 \
	  --jobs $(JOBS) --verdict
