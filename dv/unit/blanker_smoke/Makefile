# Directed smoke tests of the pulse blanker: make -C dv/unit/blanker_smoke smoke | sample_in

include ../../../tools/tools.mk

SEED ?= 1
RTL := ../../../rtl
# The sample input's own list, whose paths hold from this folder too, without its testbench
SAMPLE_IN := $(filter-out tb_sample_in.sv,$(shell cat ../sample_in/sample_in.f))

.PHONY: smoke sample_in

smoke:
	$(call sim_run,$(RTL)/jsh_pkg.sv $(RTL)/common/jsh_reset_seen.sv $(RTL)/jsh_blanker.sv tb_blanker_smoke.sv,tb,$(SEED))

sample_in:
	$(call sim_run,+incdir+../lib $(SAMPLE_IN) tb_sample_in_blank.sv,tb,$(SEED))
