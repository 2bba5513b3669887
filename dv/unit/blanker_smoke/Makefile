# Directed smoke test of the pulse blanker on its own: make -C dv/unit/blanker_smoke smoke

include ../../../tools/tools.mk

SEED ?= 1
SOURCES := ../../../rtl/jsh_pkg.sv ../../../rtl/jsh_blanker.sv tb_blanker_smoke.sv

.PHONY: smoke

smoke:
	$(call sim_run,$(SOURCES),tb,$(SEED))
