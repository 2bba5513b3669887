# Calibration unit tests: make gen, make seq and make seq_small

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/cal
SEEDS ?= 1 2
HERE := dv/unit/cal

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

GEN_SRC := rtl/jsh_pkg.sv rtl/jsh_cal_tables_pkg.sv rtl/jsh_cal_sine_rom.sv rtl/common/jsh_sync.sv \
  rtl/common/jsh_reset_seen.sv rtl/jsh_cal_gen.sv $(HERE)/tb_cal_gen.sv
SEQ_SRC := rtl/jsh_pkg.sv rtl/jsh_cal_tables_pkg.sv rtl/common/jsh_reset_seen.sv rtl/jsh_cal_phase.sv rtl/jsh_cal_port_owner.sv \
  rtl/jsh_cal_config.sv rtl/jsh_cal_results.sv rtl/jsh_cal_markers.sv rtl/jsh_cal_batch.sv \
  rtl/jsh_cal_outcome.sv rtl/jsh_cal_commit.sv rtl/jsh_cal_requests.sv rtl/jsh_cal_run.sv rtl/jsh_cal_seq.sv \
  $(UNIT_LIB) $(HERE)/tb_cal_seq.sv

.PHONY: all gen gen_reset_one seq seq_small seq_reset_one seq_reset_one_small

all: gen seq seq_small top top_large

gen:
	mkdir -p $(WORK)
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(GEN_SRC) +log=$(WORK)/gen_$$seed.log,tb_cal_gen,$$seed) || exit 1; \
	  python3 $(HERE)/gen_check.py $(WORK)/gen_$$seed.log || exit 1; \
	done

# Runs cut by core resets of one edge, then a run from sample 0
gen_reset_one:
	mkdir -p $(WORK)
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(GEN_SRC) +RESET_ONE +log=$(WORK)/gen_reset_one_$$seed.log,tb_cal_gen,$$seed) || exit 1; \
	  python3 $(HERE)/gen_check.py --runs 3 --full-runs 0 --cut-runs 0 $(WORK)/gen_reset_one_$$seed.log || exit 1; \
	done

seq:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SEQ_SRC),tb_cal_seq,$$seed) || exit 1; \
	done

seq_small:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,-DJSH_SMALL $(SEQ_SRC),tb_cal_seq,$$seed) || exit 1; \
	done

# Calibration through the whole design, DAC looped back into the ADC
.PHONY: top top_large

top:
	cd $(ROOT) && $(call sim_run,-DJSH_SMALL -f rtl/sim_macros.f -f rtl/jsh_small.f $(UNIT_LIB) $(HERE)/tb_cal_top.sv,tb_cal_top,1)

top_large:
	cd $(ROOT) && $(call sim_run,-f rtl/sim_macros.f -f rtl/jsh_large.f $(UNIT_LIB) $(HERE)/tb_cal_top.sv,tb_cal_top,1)

# Core resets of one edge in runs, each followed by a register read in the first cycle and a checked run
seq_reset_one:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SEQ_SRC) +RESET_ONE,tb_cal_seq,$$seed) || exit 1; \
	done

seq_reset_one_small:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,-DJSH_SMALL $(SEQ_SRC) +RESET_ONE,tb_cal_seq,$$seed) || exit 1; \
	done
