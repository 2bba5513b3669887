# Acquisition front testbench: one target per test, tone searches checked by acq_check.py
ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/acq_front
SEED ?= 1
HERE := dv/unit/acq_front

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

RTL := rtl/jsh_pkg.sv rtl/jsh_acq_pkg.sv rtl/jsh_acq_tables_pkg.sv rtl/common/jsh_reset_seen.sv \
	rtl/common/jsh_sync_fifo.sv rtl/common/jsh_ram_1r1w.sv rtl/common/jsh_ram_sp.sv \
	$(shell cat $(ROOT)/rtl/sim_macros.f) \
	rtl/jsh_acq_regs.sv rtl/jsh_acq_capture.sv rtl/jsh_acq_readback.sv rtl/jsh_acq_mixer.sv \
	rtl/jsh_acq_resampler.sv rtl/jsh_acq_bb_ram.sv rtl/jsh_acq_front.sv rtl/jsh_axi_master.sv
SRC := $(RTL) $(UNIT_LIB) +incdir+$(HERE) $(HERE)/tb_acq_front.sv
CORR := rtl/jsh_fft_corr_pkg.sv rtl/jsh_fft_corr_code_rom.sv rtl/jsh_fft_corr_code.sv rtl/jsh_fft_corr_phase_rom.sv rtl/jsh_fft_corr_mul.sv \
	rtl/jsh_fft_corr_acc.sv rtl/jsh_fft_corr_peak.sv rtl/jsh_fft_corr_merge.sv rtl/jsh_fft_corr_writer.sv \
	rtl/jsh_fft_corr.sv rtl/jsh_fft_twiddle_rom.sv rtl/jsh_fft_bf.sv rtl/jsh_fft_twiddle.sv rtl/jsh_fft.sv

.PHONY: capture aborts refusals resets search_errors integration budget search_8 search_16 search_40 search_long search_max search_fast search_clipped search_16_late search_16_later search_16_blanked response small

capture aborts refusals resets search_errors:
	cd $(ROOT) && $(call sim_run,$(SRC) +TEST=$@,tb_acq_front,$(SEED))

# Front and FFT correlator together
integration:
	cd $(ROOT) && $(call sim_run,-DWITH_CORR $(CORR) $(SRC) +TEST=integration,tb_acq_front,$(SEED))

# Use case 2: 14 slots, 5 kHz, 10 ms at 20 MS/s within 15 ms of core time (4,995,000 cycles)
budget:
	cd $(ROOT) && $(call sim_run,-DWITH_CORR $(CORR) $(SRC) +TEST=integration +MS=10 +KHZ=20000 +MASK=3fff \
	  +BUDGET=4995000,tb_acq_front,$(SEED))

small:
	cd $(ROOT) && $(call sim_run,-DJSH_SMALL $(SRC) +TEST=refusals,tb_acq_front,$(SEED))
	cd $(ROOT) && $(call sim_run,-DJSH_SMALL $(SRC) +TEST=capture,tb_acq_front,$(SEED))

# Tone searches: rate in kHz, length in ms, slot mask
search_8:
	$(MAKE) tone KHZ=8000 MS=2 MASK=2021 NAME=$@
search_16:
	$(MAKE) tone KHZ=16368 MS=1 MASK=000c NAME=$@
# The same with read data 200 to 250 and 400 to 450 cycles after the address
search_16_late:
	$(MAKE) tone KHZ=16368 MS=1 MASK=000c NAME=$@ SIM_ARGS="+READ_LATENCY_MIN=200 +READ_LATENCY_MAX=250"
search_16_later:
	$(MAKE) tone KHZ=16368 MS=1 MASK=000c NAME=$@ SIM_ARGS="+READ_LATENCY_MIN=400 +READ_LATENCY_MAX=450"
# The same with pulses blanked in about 5% of the samples
search_16_blanked:
	$(MAKE) tone KHZ=16368 MS=1 MASK=000c BLANK_DUTY=0.05 NAME=$@
search_40:
	$(MAKE) tone KHZ=40000 MS=1 MASK=0080 FIRST=3 NAME=$@
search_long:
	$(MAKE) tone KHZ=8000 MS=11 MASK=0002 NAME=$@
search_max:
	$(MAKE) tone KHZ=40000 MS=20 MASK=1000 FIRST=0 NAME=$@
# The same with the shift two steps low, so that the tone clips the baseband
search_clipped:
	$(MAKE) tone KHZ=16368 MS=1 MASK=000c LOUDER=2 NAME=$@
# A rate word twice too large is refused. With the check forced off, each slot ends halfway
# through the snapshot and the readback drops the reads still in flight before the next slot.
search_fast:
	$(MAKE) tone KHZ=16368 MS=1 MASK=0003 RATE_SCALE=2 NAME=$@ SIM_ARGS=+FORCE_RATE

FIRST ?= -7
RATE_SCALE ?= 1
LOUDER ?= 0
BLANK_DUTY ?= 0
SIM_ARGS ?=

tone:
	mkdir -p $(WORK)
	cd $(ROOT) && python3 $(HERE)/acq_check.py stimulus --khz $(KHZ) --ms $(MS) --mask $(MASK) \
	  --first $(FIRST) --rate-scale $(RATE_SCALE) --louder $(LOUDER) --blank-duty $(BLANK_DUTY) --out $(WORK)/$(NAME) > $(WORK)/$(NAME).args
	cd $(ROOT) && $(call sim_run,$(SRC) +TEST=search +STIM=$(WORK)/$(NAME).stim \
	  +OUT=$(WORK)/$(NAME).out $(SIM_ARGS) $$(cat $(WORK)/$(NAME).args),tb_acq_front,$(SEED))
	cd $(ROOT) && python3 $(HERE)/acq_check.py check --out $(WORK)/$(NAME)

response:
	cd $(ROOT) && python3 rtl/gen/gen_acq_tables.py --response
