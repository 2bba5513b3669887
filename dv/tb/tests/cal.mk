# Calibration tests: make -C dv/tb -f tests/cal.mk cal TEST=name BUILD=small|large SEED=n
#   [RATE=hz WIDTH=n COUNT=slots WINDOW=epochs]
# The truth script writes each band's delays, filter taps and per-slot curves first, for
# the rate, ADC width, batch size and window that the test uses.

include Makefile

RATE ?= 20e6
WIDTH ?= 2
COUNT ?= 14
WINDOW ?= 20
# The batched run at 40 MS/s takes a half spacing of one sample. The two samples nearest
# 0.025 chip leave too much noise in windows of 10 epochs for 1 ns on every slot.
CAL_SPACING_40e6_7_10 := --half-samples 1
TRUTH_ARGS = --seed $(SEED) --rate $(RATE) --width $(WIDTH) --count $(COUNT) --window $(WINDOW) \
  $(CAL_SPACING_$(RATE)_$(COUNT)_$(WINDOW))
CAL_BANDS_small := 0
CAL_BANDS_large := 0 1

# Truth files are shared by every run with the same arguments and the same scripts, because
# the script takes about a minute per band. The test runner points TEST_CACHE_DIR at a folder
# of its run, and the lock makes a second run wait for the first one's file.
TEST_CACHE_DIR ?= $(WORK)
TRUTH_KEY := $(shell cat $(ROOT)/dv/scripts/cal_truth.py $(ROOT)/rtl/gen/gen_cal_tables.py | sha1sum | cut -c1-12)
TRUTH_DIR = $(TEST_CACHE_DIR)/cal_truth/$(TRUTH_KEY)_$(SEED)_$(RATE)_$(WIDTH)_$(COUNT)_$(WINDOW)
CAL_TRUTHS = $(foreach band,$(CAL_BANDS_$(BUILD)),+CAL_TRUTH$(band)=$(TRUTH_DIR)/truth$(band).txt)

# Truth of each band: $(call cal_truths,BANDS)
cal_truths = mkdir -p $(TRUTH_DIR) && \
  for band in $(1); do \
    truth=$(TRUTH_DIR)/truth$$band; \
    flock $$truth.lock sh -c "[ -s $$truth.txt ] || { python3 $(ROOT)/dv/scripts/cal_truth.py \
      $(TRUTH_ARGS) --band $$band -o $$truth.tmp > $$truth.log && mv $$truth.tmp $$truth.txt; }" \
      || { cat $$truth.log; exit 1; }; \
    cat $$truth.log; \
  done

.PHONY: cal cal_truth

# The truth files alone, and last the plus arguments that name them
cal_truth:
	mkdir -p $(BUILD_DIR)
	$(call cal_truths,$(CAL_BANDS_$(BUILD)))
	@echo $(CAL_TRUTHS)

cal: cal_truth
	cd $(ROOT) && $(call sim_run,$(SRC) +TEST=$(TEST) +SEED=$(SEED) $(CAL_TRUTHS) $(PLUSARGS),tb,$(SEED))

# The model alone on the loopback's samples, one batch: make -C dv/tb -f tests/cal.mk cal_model [RATE=hz WIDTH=n]
CAL_MODEL_SRC := +define+JSH_SMALL rtl/jsh_pkg.sv -f dv/model/model.f +incdir+dv/tb \
  dv/tb/jsh_tb_if.sv dv/tb/jsh_tb_pkg.sv dv/tb/jsh_cal_model_check.sv

.PHONY: cal_model

cal_model:
	$(call cal_truths,0)
	cd $(ROOT) && $(call sim_run,$(CAL_MODEL_SRC) +CAL_TRUTH0=$(TRUTH_DIR)/truth0.txt +RATE=$(RATE) +WIDTH=$(WIDTH) +SEED=$(SEED),jsh_cal_model_check,$(SEED))
