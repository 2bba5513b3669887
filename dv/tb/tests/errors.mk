# Error tests from a random start state: make -C dv/tb -f tests/errors.mk random_start TEST=name

include Makefile

# Every design module starts two-state random; packages hold no state
RANDOM_MODULES = $(filter-out %_pkg,$(basename $(notdir $(shell cat $(ROOT)/rtl/jsh_$(BUILD).f $(ROOT)/rtl/sim_macros.f))))

.PHONY: random_start

random_start:
	mkdir -p $(BUILD_DIR)
	cd $(ROOT) && $(call sim_run,$(call sim_random_start,$(SEED),$(RANDOM_MODULES)) $(SRC) +TEST=$(TEST) +SEED=$(SEED) +RANDOM_START $(PLUSARGS),tb,$(SEED))
