# Meander and time-mark unit testbench, large and small build
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/verilator.mk
include $(ROOT)/dv/unit/lib/lib.mk

SEED ?= 1
TEST ?= all
PLUSARGS ?=
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/meander
SOURCES := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_mtm_pkg.sv $(ROOT)/rtl/common/jsh_sync_fifo.sv \
	$(ROOT)/rtl/common/jsh_ram_1r1w.sv $(ROOT)/rtl/common/jsh_reset_seen.sv $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f)) \
	$(ROOT)/rtl/jsh_mtm_sync.sv $(ROOT)/rtl/jsh_mtm_symbol.sv $(ROOT)/rtl/jsh_mtm_regs.sv \
	$(ROOT)/rtl/jsh_meander.sv $(UNIT_LIB) +incdir+$(ROOT)/dv/model $(ROOT)/dv/model/jsh_model_pkg.sv \
	tb_meander.sv

.PHONY: lint meander meander_small verilator verilator_small

RTL := rtl/jsh_pkg.sv rtl/jsh_mtm_pkg.sv rtl/common/jsh_sync_fifo.sv rtl/common/jsh_ram_1r1w.sv \
	rtl/common/jsh_reset_seen.sv rtl/jsh_mtm_sync.sv rtl/jsh_mtm_symbol.sv rtl/jsh_mtm_regs.sv rtl/jsh_meander.sv
MACRO_MODELS := $(shell cat $(ROOT)/rtl/sim_macros.f)

# Both builds of the unit alone: Verilator, slang and the synthesis rules
lint:
	cd $(ROOT) && for defines in "" "-DJSH_SMALL"; do \
	  verilator --lint-only -Wall --top-module jsh_meander $$defines -f rtl/sim_macros.f $(RTL) && \
	  slang --quiet -Werror --top jsh_meander $$defines -f rtl/sim_macros.f $(RTL) && \
	  $(call synth_lint,jsh_meander,$$defines $(RTL),$(MACRO_MODELS)) || exit 1; \
	done
	@echo PASS

meander:
	$(call sim_run,$(SOURCES) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS),tb_meander,$(SEED))

meander_small:
	$(call sim_run,-DJSH_SMALL $(SOURCES) +TEST=$(TEST) +SEED=$(SEED),tb_meander,$(SEED))

STRING_SOURCES := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/common/jsh_reset_seen.sv $(ROOT)/rtl/jsh_rec_former.sv tb_string_record.sv

.PHONY: string_record string_record_small switch_wrap

string_record:
	$(call sim_run,$(STRING_SOURCES),tb_string_record,$(SEED))

string_record_small:
	$(call sim_run,-DJSH_SMALL $(STRING_SOURCES),tb_string_record,$(SEED))

switch_wrap:
	$(call sim_run,$(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/common/jsh_reset_seen.sv $(ROOT)/rtl/jsh_loop_window.sv tb_switch_wrap.sv,tb_switch_wrap,$(SEED))

# The same testbench in Verilator, which later measures coverage
verilator verilator_small: verilator%:
	mkdir -p $(WORK)
	$(VERILATOR_TB) --top-module tb_meander \
	  $(if $(filter _small,$*),-DJSH_SMALL) -Mdir $(WORK)/verilator$* -j 2 $(SOURCES) \
	  > $(WORK)/verilator$*.build.log 2>&1 || { tail -20 $(WORK)/verilator$*.build.log; exit 1; }
	$(WORK)/verilator$*/Vtb_meander +TEST=$(TEST) +SEED=$(SEED) > $(WORK)/verilator$*.log 2>&1; \
	  status=$$?; grep -E '^(ERROR|PASS|FAIL|$(TEST):)' $(WORK)/verilator$*.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(WORK)/verilator$*.log
