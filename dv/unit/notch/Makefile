# CW notch unit tests: make -C dv/unit/notch CASE [SEED=N], figures for the chapter's numbers

include ../../../tools/tools.mk

ROOT := ../../..
SEED ?= 1
JOBS ?= 2
HERE := dv/unit/notch
RTL ?= $(HERE)/notch.f
SOURCES := +incdir+dv/unit/lib +incdir+$(HERE) +incdir+dv/tb -f $(RTL) -f dv/model/model.f \
  dv/unit/lib/jsh_reg_if.sv dv/unit/lib/jsh_axil_if.sv dv/unit/lib/jsh_wsrc_if.sv dv/unit/lib/jsh_unit_tb_pkg.sv \
  $(HERE)/tb_notch.sv
CASES := passthrough fixed adapt automatic double_rise convergence saturation commit bypass break core_reset \
  core_reset_one
VECTORS := 2 3

.PHONY: all model $(CASES) $(addsuffix _small,$(CASES)) figures figures_truth theory

all: model $(CASES)

# The model against the NumPy fixed-point vectors
model:
	cd $(ROOT) && for v in $(VECTORS); do \
	  $(call sim_run,rtl/jsh_pkg.sv -f dv/model/model.f dv/unit/notch/tb_notch_model.sv \
	    +VECTORS=dv/tests/cases/notch_vectors_$$v.txt,tb_notch_model,$(SEED)) || exit 1; \
	done

$(CASES):
	cd $(ROOT) && $(call sim_run,$(SOURCES) +TEST=$@,tb,$(SEED))

$(addsuffix _small,$(CASES)): %_small:
	cd $(ROOT) && $(call sim_run,-DJSH_SMALL $(SOURCES) +TEST=$*,tb,$(SEED))

# Suppression and convergence measured on the RTL
figures:
	cd $(ROOT) && $(call sim_run,$(SOURCES) +TEST=figures,tb,$(SEED))

# Every figure of the chapter from the NumPy model, with its theory
figures_truth:
	cd $(ROOT)/dv/scripts && python3 notch_truth.py figures --jobs $(JOBS)

theory:
	cd $(ROOT)/dv/scripts && python3 notch_truth.py theory
