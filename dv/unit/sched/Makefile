# Lane scheduler testbench: make sched (large build) and make sched_small

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
SEEDS ?= 1 2
HERE := dv/unit/sched

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

SRC := -f rtl/sim_macros.f rtl/jsh_pkg.sv rtl/common/jsh_ram_1r1w.sv rtl/jsh_code_state_rom.sv \
  rtl/jsh_sched_regs.sv rtl/jsh_sched_admit.sv rtl/jsh_sched_snapshot.sv rtl/jsh_sched_start.sv \
  rtl/jsh_sched_cmd.sv rtl/jsh_sched_chan.sv rtl/jsh_sched_rr.sv rtl/jsh_sched_events.sv \
  rtl/jsh_lane_sched.sv rtl/common/jsh_reset_seen.sv $(UNIT_LIB) $(HERE)/tb_sched.sv

.PHONY: all sched sched_small

all: sched sched_small

sched:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SRC),tb_sched,$$seed) || exit 1; \
	done

sched_small:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,-DJSH_SMALL $(SRC),tb_sched,$$seed) || exit 1; \
	done
