# FFT correlator: make model_check, chain, rtl, rtl_error, rtl_stats, rtl_stats_chain, detect_short,
# detect, detect_centre, detect_lowpass, detect_centre_lowpass, detect_chain, detect_blanked,
# rtl_stats_blanked, detect_nominal, tone, tone_clipped, losses

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/fft_detect
HERE := dv/unit/fft_detect
SCRIPTS := $(ROOT)/dv/scripts
TRIALS ?= 8
JOBS ?= 2
DETECT_TRIALS ?= 400
DETECT_CN0 ?= 35 36 37 38 39
DETECT_SEED ?= 1
CENTRE_SEED ?= 3
SHORT_TRIALS ?= 60
TONE_MAX_LOSS ?= 1.0
NOISE_TRIALS ?= 3000

include $(ROOT)/tools/tools.mk

SIM_FLAGS += --timescale 1ns/1ps
MODEL_SRC := rtl/jsh_pkg.sv -f dv/model/model.f +incdir+$(HERE)

.PHONY: trials model_check chain rtl rtl_error rtl_stats rtl_stats_chain detect_short detect \
  detect_centre detect_centre_short detect_lowpass detect_centre_lowpass detect_chain detect_blanked \
  rtl_stats_blanked detect_nominal tone tone_clipped losses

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

# The design on the trials, every record word against the model and the model against NumPy
RTL_SRC := +define+JSH_SMALL -f rtl/jsh_small.f -f rtl/sim_macros.f -f dv/model/model.f +incdir+$(HERE)

rtl: trials
	cd $(ROOT) && $(call sim_run,$(RTL_SRC) $(HERE)/tb_fft_corr.sv \
	  +TRIALS_DIR=$(WORK)/trials +TRIALS=$(TRIALS),tb_fft_corr,1)

# An error response on the record of the third slot ends the search
rtl_error: trials
	cd $(ROOT) && $(call sim_run,$(RTL_SRC) $(HERE)/tb_fft_corr.sv \
	  +TRIALS_DIR=$(WORK)/trials +TRIALS=6 +ERROR_SLOT=2,tb_fft_corr,2)

# The first 39 dB-Hz and noise-only trials of the detect run, in searches of 14 slots
STATS_SEARCHES ?= 4

rtl_stats:
	mkdir -p $(WORK)
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --pfa-slot 1e-4 --export $(WORK)/stats_trials \
	  --export-count $$(( 14 * $(STATS_SEARCHES) )) --export-stats
	cd $(ROOT) && for search in $$(seq 0 $$(( $(STATS_SEARCHES) - 1 ))); do \
	  $(call sim_run,$(RTL_SRC) $(HERE)/tb_fft_corr.sv +TRIALS_DIR=$(WORK)/stats_trials \
	    +TRIALS=14 +FIRST=$$(( 14 * search )) +ALPHA=1042,tb_fft_corr,3) || exit 1; \
	done

# The same for the first trials of detect_chain, from 2-bit samples through the front arithmetic
rtl_stats_chain:
	mkdir -p $(WORK)
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --pfa-slot 1e-4 --baseband chain \
	  --export $(WORK)/chain_trials --export-count 28 --export-stats
	cd $(ROOT) && for search in 0 1; do \
	  $(call sim_run,$(RTL_SRC) $(HERE)/tb_fft_corr.sv +TRIALS_DIR=$(WORK)/chain_trials \
	    +TRIALS=14 +FIRST=$$(( 14 * search )) +ALPHA=1042,tb_fft_corr,4) || exit 1; \
	done

# Detection statistics of the fixed-point arithmetic (NumPy, checked by model_check and the rtl
# targets) on baseband made by the front's resampling from Gaussian samples at 20 MS/s. The
# threshold is set for 1e-4 false alarms per slot search, so that the requirement of at most 1e-3
# can be shown with confidence; detect_nominal sets it for 1e-3 itself.
# Uniform placement is judged against the curve averaged over placement, and placement on a cell
# and row (the centre targets) against the curve of a cell. The short forms judge each figure by
# its 95% interval. The lowpass targets cut the baseband with an ideal lowpass at 480 kHz instead,
# for comparison only.
DETECT_ARGS = --pfa-slot 1e-4 --cn0 $(DETECT_CN0) --trials $(DETECT_TRIALS) \
  --noise-trials $(NOISE_TRIALS) --jobs $(JOBS) --verdict
SHORT_ARGS = --pfa-slot 1e-4 --cn0 36 37 38 39 --trials $(SHORT_TRIALS) --noise-trials $(SHORT_TRIALS) \
  --jobs $(JOBS) --verdict --interval

detect_short:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 2 $(SHORT_ARGS)

detect:
	cd $(SCRIPTS) && python3 acq_detect.py --seed $(DETECT_SEED) $(DETECT_ARGS)

detect_centre_short:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 2 --placement centre $(SHORT_ARGS)

detect_centre:
	cd $(SCRIPTS) && python3 acq_detect.py --seed $(CENTRE_SEED) --placement centre $(DETECT_ARGS)

detect_lowpass:
	cd $(SCRIPTS) && python3 acq_detect.py --seed $(DETECT_SEED) --baseband lowpass $(DETECT_ARGS)

detect_centre_lowpass:
	cd $(SCRIPTS) && python3 acq_detect.py --seed $(CENTRE_SEED) --placement centre --baseband lowpass \
	  $(DETECT_ARGS)

# Loss and false peaks with a CW tone in the slot, against the loss that the chapter states
tone:
	cd $(SCRIPTS) && python3 acq_tone.py --seed 1 --jobs $(JOBS) --max-loss $(TONE_MAX_LOSS)

# Tones that clip the 8-bit baseband at the nominal noise level, reported without a verdict
tone_clipped:
	cd $(SCRIPTS) && python3 acq_tone.py --seed 1 --jobs $(JOBS) --levels 10 13

detect_chain:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --pfa-slot 1e-4 --baseband chain \
	  --cn0 36 37 38 39 --trials 200 --noise-trials 200 --jobs $(JOBS) --verdict

# Pd at 39 dB-Hz with 5% of the mixer's input flagged in pulses of 2 to 20 us and taken as 0,
# and the first of those trials on the design
BLANKED_TRIALS ?= 300

detect_blanked:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --pfa-slot 1e-4 --pulse-duty 0.05 \
	  --cn0 38 39 --trials $(BLANKED_TRIALS) --noise-trials 200 --jobs $(JOBS) --verdict --pd-only

rtl_stats_blanked:
	mkdir -p $(WORK)
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --pfa-slot 1e-4 --pulse-duty 0.05 \
	  --cn0 38 39 --export $(WORK)/blanked_trials --export-count 28 --export-stats
	cd $(ROOT) && for search in 0 1; do \
	  $(call sim_run,$(RTL_SRC) $(HERE)/tb_fft_corr.sv +TRIALS_DIR=$(WORK)/blanked_trials \
	    +TRIALS=14 +FIRST=$$(( 14 * search )) +ALPHA=1042,tb_fft_corr,4) || exit 1; \
	done

detect_nominal:
	cd $(SCRIPTS) && python3 acq_detect.py --seed 1 --trials 400 --noise-trials 3000 --jobs $(JOBS) \
	  --verdict

# Losses of a satellite on a cell and row, by calculation and on the fixed-point arithmetic,
# reported without a verdict
LOSS_TRIALS ?= 60

losses:
	cd $(SCRIPTS) && python3 acq_losses.py --trials $(LOSS_TRIALS)
