# Common library testbenches: make sync ram_sp ram_1r1w sync_fifo async_fifo regs lint verilator

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/common
SEEDS ?= 1 2 3
HERE := dv/unit/common

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/verilator.mk

SIM_FLAGS += --timescale 1ns/1ps

SRC_sync := rtl/common/jsh_sync.sv $(HERE)/tb_sync.sv
SRC_ram_sp := -f rtl/sim_macros.f rtl/common/jsh_ram_sp.sv $(HERE)/ram_sp_check.sv $(HERE)/tb_ram_sp.sv
SRC_ram_1r1w := -f rtl/sim_macros.f rtl/common/jsh_ram_1r1w.sv $(HERE)/ram_1r1w_check.sv $(HERE)/tb_ram_1r1w.sv
SRC_sync_fifo := -f rtl/sim_macros.f rtl/common/jsh_ram_1r1w.sv rtl/common/jsh_reset_seen.sv rtl/common/jsh_sync_fifo.sv \
  $(HERE)/sync_fifo_check.sv $(HERE)/tb_sync_fifo.sv
SRC_async_fifo := rtl/common/jsh_sync.sv rtl/common/jsh_reset_seen.sv rtl/common/jsh_reset_handshake.sv rtl/common/jsh_async_fifo.sv \
  $(HERE)/tb_async_fifo.sv

TESTS := sync ram_sp ram_1r1w sync_fifo async_fifo

.PHONY: all $(TESTS) regs lint verilator random_start $(addprefix verilator-,$(TESTS))

all: $(TESTS) regs lint verilator random_start

# Each seed runs in the simulator; any failing seed fails the target
$(TESTS):
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SRC_$@),tb_$@,$$seed) || exit 1; \
	done

# The FIFOs from a random start state instead of unknowns
RANDOM_sync_fifo := jsh_sync_fifo jsh_ram_1r1w jsh_reset_seen fakeregfile_128x64 fakeregfile_64x64
RANDOM_async_fifo := jsh_async_fifo jsh_reset_handshake jsh_reset_seen jsh_sync

random_start:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  for test in sync_fifo async_fifo; do \
	    echo "seed $$seed $$test"; \
	    if [ $$test = sync_fifo ]; then \
	      $(call sim_run,$(call sim_random_start,$$seed,$(RANDOM_sync_fifo)) $(SRC_sync_fifo),tb_sync_fifo,$$seed) || exit 1; \
	    else \
	      $(call sim_run,$(call sim_random_start,$$seed,$(RANDOM_async_fifo)) $(SRC_async_fifo),tb_async_fifo,$$seed) || exit 1; \
	    fi; \
	  done; \
	done

# Register header against the package
regs:
	mkdir -p $(WORK)
	cd $(ROOT) && python3 $(HERE)/check_regs.py --work $(WORK)

# Library in the configurations the units use: lint, then synthesis elaboration
MACRO_MODELS := $(shell cat $(ROOT)/rtl/sim_macros.f)
LINT_SRC := rtl/common/jsh_sync.sv rtl/common/jsh_reset_seen.sv rtl/common/jsh_reset_handshake.sv rtl/common/jsh_async_fifo.sv \
  rtl/common/jsh_sync_fifo.sv rtl/common/jsh_ram_sp.sv rtl/common/jsh_ram_1r1w.sv $(HERE)/lint_top.sv

lint:
	cd $(ROOT) && verilator --lint-only -Wall --top-module lint_top -f rtl/sim_macros.f $(LINT_SRC)
	cd $(ROOT) && slang --quiet -Werror --top lint_top -f rtl/sim_macros.f $(LINT_SRC)
	cd $(ROOT) && $(call synth_lint,lint_top,$(LINT_SRC),$(MACRO_MODELS))
	@echo PASS

# The same testbenches in Verilator, which later measures coverage
verilator: $(addprefix verilator-,$(TESTS))
	@echo PASS

$(addprefix verilator-,$(TESTS)): verilator-%:
	mkdir -p $(WORK)/verilator
	cd $(ROOT) && $(VERILATOR_TB) \
	  --timescale 1ns/1ps --top-module tb_$* -Mdir $(WORK)/verilator/$* -j 4 $(SRC_$*) \
	  > $(WORK)/verilator/$*.build.log 2>&1 || { tail -20 $(WORK)/verilator/$*.build.log; exit 1; }
	$(WORK)/verilator/$*/Vtb_$* +verilator+seed+1 > $(WORK)/verilator/$*.log 2>&1; \
	  status=$$?; tail -3 $(WORK)/verilator/$*.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(WORK)/verilator/$*.log
