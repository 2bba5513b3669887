# Jinsha-GNSS build and check targets

BUILD_DIR ?= build
TOP := jsh_top
BUILDS := large small

FLIST_large := rtl/jsh_large.f
FLIST_small := rtl/jsh_small.f
DEFINES_large :=
DEFINES_small := -DJSH_SMALL
MACRO_MODELS := $(shell cat rtl/sim_macros.f)

include tools/tools.mk
include tools/synth.mk
include tools/layout.mk
include syn/layout.mk

export BUILD_DIR := $(abspath $(BUILD_DIR))

.PHONY: all lint test test-full elab mutants formal coverage versions $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# Lint: Verilator and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(DEFINES_$*) -f rtl/sim_macros.f -f $(FLIST_$*)
	slang --quiet -Werror --top $(TOP) $(DEFINES_$*) -f rtl/sim_macros.f -f $(FLIST_$*)

# Tests: the ci and known-issue lines of dv/tests.list, and with test-full the full lines too
test:
	dv/run_tests

test-full:
	dv/run_tests --full

# Elaboration: synthesis reads each build and refuses latches, loops and bad nets
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call synth_lint,$(TOP),$(DEFINES_$*) -f $(FLIST_$*),$(MACRO_MODELS))

# Mutants: each deliberate test bug of the units in CI, on its own copy of the tree
mutants:
	python3 dv/mutants/mutants.py run

# Formal: the scheduler with the ring and the blocks of the proof list, at small sizes
PROOFS := sched_ring async_fifo event_merge cal_port_owner acq_pingpong

# The proofs run side by side, each with its own log, and one that leaves no status fails
formal:
	mkdir -p $(BUILD_DIR)/formal
	for proof in $(PROOFS); do \
	  rm -f $(BUILD_DIR)/formal/$$proof.status; \
	  (cd formal/$$proof && sby -f --prefix $(BUILD_DIR)/formal/$$proof $$proof.sby \
	    > $(BUILD_DIR)/formal/$$proof.log 2>&1; echo $$? > $(BUILD_DIR)/formal/$$proof.status) & \
	done; wait; \
	failed=0; for proof in $(PROOFS); do \
	  grep -h 'DONE' $(BUILD_DIR)/formal/$$proof.log; \
	  [ "$$(cat $(BUILD_DIR)/formal/$$proof.status 2>/dev/null)" = 0 ] || { echo "$$proof: FAIL"; failed=1; }; \
	done; [ $$failed -eq 0 ]

# Coverage: line and branch coverage of the RTL and the covergroup bins, all from Verilator's
# own coverage data of the runs in dv/coverage/coverage.py
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	python3 dv/coverage/coverage.py --work $(BUILD_DIR)/coverage --jobs $(COVERAGE_JOBS)

versions:
	@$(TOOL_VERSIONS)
