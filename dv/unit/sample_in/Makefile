# Sample input unit tests: make -C dv/unit/sample_in TEST [SEED=N]

include ../../../tools/tools.mk

SEED ?= 1
SOURCES := +incdir+../lib -F sample_in.f
TESTS := format regs ratio overrun adc_reset core_reset core_reset_one lanes agc

.PHONY: all $(TESTS) $(addsuffix _small,$(TESTS))

all: $(TESTS)

$(TESTS):
	$(call sim_run,$(SOURCES) +TEST=$@,tb,$(SEED))

$(addsuffix _small,$(TESTS)): %_small:
	$(call sim_run,-DJSH_SMALL $(SOURCES) +TEST=$*,tb,$(SEED))
