# Meander and time-mark unit testbench, large and small build
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk

SEED ?= 1
TEST ?= all
SOURCES := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_mtm_pkg.sv $(ROOT)/rtl/common/jsh_sync_fifo.sv \
	$(ROOT)/rtl/common/jsh_ram_1r1w.sv $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f)) \
	$(ROOT)/rtl/jsh_mtm_sync.sv $(ROOT)/rtl/jsh_mtm_symbol.sv $(ROOT)/rtl/jsh_mtm_regs.sv \
	$(ROOT)/rtl/jsh_meander.sv mtm_model.sv tb_meander.sv

.PHONY: meander meander_small

meander:
	$(call sim_run,$(SOURCES) +TEST=$(TEST) +SEED=$(SEED),tb_meander,$(SEED))

meander_small:
	$(call sim_run,-DJSH_SMALL $(SOURCES) +TEST=$(TEST) +SEED=$(SEED),tb_meander,$(SEED))

STRING_SOURCES := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_rec_former.sv tb_string_record.sv

.PHONY: string_record string_record_small

string_record:
	$(call sim_run,$(STRING_SOURCES),tb_string_record,$(SEED))

string_record_small:
	$(call sim_run,-DJSH_SMALL $(STRING_SOURCES),tb_string_record,$(SEED))
