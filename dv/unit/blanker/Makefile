# Pulse blanker unit tests: make -C dv/unit/blanker CASE [SEED=N]

include ../../../tools/tools.mk

ROOT := ../../..
SEED ?= 1
HERE := dv/unit/blanker
RTL ?= dv/unit/notch/notch.f
SOURCES := +incdir+dv/unit/lib +incdir+$(HERE) +incdir+dv/tb -f $(RTL) -f dv/model/model.f \
  dv/unit/lib/jsh_reg_if.sv dv/unit/lib/jsh_axil_if.sv dv/unit/lib/jsh_wsrc_if.sv dv/unit/lib/jsh_unit_tb_pkg.sv \
  $(HERE)/tb_blanker.sv
CASES := edges merge level_step breaks resets commits one_bit regs notch_pulses bypass

.PHONY: all noise $(CASES) $(addsuffix _small,$(CASES))

all: $(CASES)

$(CASES):
	cd $(ROOT) && $(call sim_run,$(SOURCES) +TEST=$@,tb,$(SEED))

$(addsuffix _small,$(CASES)): %_small:
	cd $(ROOT) && $(call sim_run,-DJSH_SMALL $(SOURCES) +TEST=$*,tb,$(SEED))

# Blanked fraction on noise alone: make -C dv/unit/blanker noise WIDTH=2|3|4 [SAMPLES=N]
WIDTH ?= 4
SAMPLES ?= 4000000

noise:
	cd $(ROOT) && $(call sim_run,$(SOURCES) +TEST=noise +WIDTH=$(WIDTH) +SAMPLES=$(SAMPLES),tb,$(SEED))
