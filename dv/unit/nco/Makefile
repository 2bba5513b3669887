# Slot NCO bank testbench: make bank, and bank_small for the small build

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
SEEDS ?= 1 2 3
HERE := dv/unit/nco

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

SRC := rtl/jsh_pkg.sv rtl/common/jsh_reset_seen.sv rtl/jsh_bias_table.sv rtl/jsh_nco_words.sv rtl/jsh_nco_bank.sv $(UNIT_LIB) $(HERE)/tb_nco.sv

.PHONY: all bank bank_small

all: bank bank_small

bank:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SRC),tb_nco,$$seed) || exit 1; \
	done

bank_small:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,-DJSH_SMALL $(SRC),tb_nco,$$seed) || exit 1; \
	done
