# Calibration tests: make -C dv/tb -f tests/cal.mk cal TEST=name BUILD=small|large SEED=n
#   [RATE=hz WIDTH=n COUNT=slots WINDOW=epochs]
# The truth script writes each band's delays, filter taps and per-slot curves first, for
# the rate, ADC width, batch size and window that the test uses.

include Makefile

RATE ?= 20e6
WIDTH ?= 2
COUNT ?= 14
WINDOW ?= 20
CAL_DIR = $(WORK)/cal_$(BUILD)_$(SEED)_$(RATE)_$(WIDTH)_$(COUNT)_$(WINDOW)
# The batched run at 40 MS/s takes a half spacing of one sample. The two samples nearest
# 0.025 chip leave too much noise in windows of 10 epochs for 1 ns on every slot.
CAL_SPACING_40e6_7_10 := --half-samples 1
TRUTH_ARGS = --seed $(SEED) --rate $(RATE) --width $(WIDTH) --count $(COUNT) --window $(WINDOW) \
  $(CAL_SPACING_$(RATE)_$(COUNT)_$(WINDOW))
CAL_BANDS_small := 0
CAL_BANDS_large := 0 1
CAL_TRUTHS = $(foreach band,$(CAL_BANDS_$(BUILD)),+CAL_TRUTH$(band)=$(CAL_DIR)/truth$(band).txt)

.PHONY: cal cal_truth

# The truth files alone, and last the plus arguments that name them
cal_truth:
	mkdir -p $(CAL_DIR)
	for band in $(CAL_BANDS_$(BUILD)); do \
	  python3 $(ROOT)/dv/scripts/cal_truth.py $(TRUTH_ARGS) --band $$band \
	    -o $(CAL_DIR)/truth$$band.txt || exit 1; \
	done
	@echo $(CAL_TRUTHS)

cal: cal_truth
	cd $(ROOT) && $(call sim_run,$(SRC) +TEST=$(TEST) +SEED=$(SEED) $(CAL_TRUTHS) $(PLUSARGS),tb,$(SEED))

# The model alone on the loopback's samples, one batch: make -C dv/tb -f tests/cal.mk cal_model [RATE=hz WIDTH=n]
CAL_MODEL_SRC := +define+JSH_SMALL rtl/jsh_pkg.sv -f dv/model/model.f +incdir+dv/tb \
  dv/tb/jsh_tb_if.sv dv/tb/jsh_tb_pkg.sv dv/tb/jsh_cal_model_check.sv

.PHONY: cal_model

cal_model:
	mkdir -p $(CAL_DIR)
	python3 $(ROOT)/dv/scripts/cal_truth.py $(TRUTH_ARGS) --band 0 -o $(CAL_DIR)/truth0.txt
	cd $(ROOT) && $(call sim_run,$(CAL_MODEL_SRC) +CAL_TRUTH0=$(CAL_DIR)/truth0.txt +RATE=$(RATE) +WIDTH=$(WIDTH) +SEED=$(SEED),jsh_cal_model_check,$(SEED))
