# Correlator lane testbench: make random edges abandon throughput reset reset_one
# restart, and the same with _small for the small build

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
SEEDS ?= 1 2 3
HERE := dv/unit/lane

include $(ROOT)/tools/tools.mk

SRC := rtl/jsh_pkg.sv rtl/common/jsh_reset_seen.sv rtl/jsh_sincos_rom.sv rtl/jsh_lane_dp.sv rtl/jsh_lane_fetch.sv \
  rtl/jsh_lane_events.sv rtl/jsh_corr_lane.sv \
  $(HERE)/lane_ref_pkg.sv $(HERE)/tb_lane.sv

TESTS := random edges abandon throughput reset reset_one restart

.PHONY: all $(TESTS) $(addsuffix _small,$(TESTS))

all: $(TESTS) $(addsuffix _small,$(TESTS))

$(TESTS):
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SRC) +test=$@,tb_lane,$$seed) || exit 1; \
	done

$(addsuffix _small,$(TESTS)):
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,-DJSH_SMALL $(SRC) +test=$(@:_small=),tb_lane,$$seed) || exit 1; \
	done
