# Use case 4 at the meander unit: make -C dv/unit/mtm_uc4 uc4 SEED=n [STRINGS=n] [BUILD=small]
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk

SEED ?= 1
STRINGS ?= 6
BUILD ?= large
DEFINES_small := +define+JSH_SMALL
DEFINES_large :=
SOURCES := $(DEFINES_$(BUILD)) $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_mtm_pkg.sv \
	$(ROOT)/rtl/common/jsh_sync_fifo.sv $(ROOT)/rtl/common/jsh_ram_1r1w.sv \
	$(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f)) \
	$(ROOT)/rtl/jsh_mtm_sync.sv $(ROOT)/rtl/jsh_mtm_symbol.sv $(ROOT)/rtl/jsh_mtm_regs.sv \
	$(ROOT)/rtl/jsh_meander.sv +incdir+$(ROOT)/dv/model $(ROOT)/dv/model/jsh_model_pkg.sv \
	tb_mtm_uc4.sv

.PHONY: uc4 uc4_seeds

uc4:
	$(call sim_run,$(SOURCES) +SEED=$(SEED) +STRINGS=$(STRINGS),tb_mtm_uc4,$(SEED))

# Seeds 1 to 8, for the rates of the verification plan
uc4_seeds:
	for seed in 1 2 3 4 5 6 7 8; do \
	  $(MAKE) --no-print-directory uc4 SEED=$$seed || exit 1; \
	done
