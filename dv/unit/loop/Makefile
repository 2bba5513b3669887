# Loop processor testbench

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/loop
SEEDS ?= 1 2
JITTER_SEEDS ?= 3 4 5 6 7 8 9 10 11 12 13 14 15 16
JITTER_SECONDS ?= 30
PULLIN_CN0 ?= 39 35
PULLIN_SEEDS ?= 1
PULLIN_TRIALS ?= 1000
PULLIN_SWEEP_SEEDS ?= 2 3 4 5 6 7 8 9 10 11
PULLIN_ARGS ?=
PULLIN_TAG ?= pullin
FALSE_LOCK_SECONDS ?= 600
FALSE_LOCK_SEEDS ?= 1 2 3 4
PROFILE_TRIALS ?= 1000
PROFILE_CN0 ?= 39 35
PROFILE_TAG ?= pullin
HERE := dv/unit/loop

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

RTL := rtl/jsh_pkg.sv rtl/jsh_loop_tables_pkg.sv rtl/jsh_cal_tables_pkg.sv rtl/jsh_loop_pkg.sv rtl/common/jsh_ram_1r1w.sv \
  rtl/common/jsh_reset_seen.sv rtl/jsh_cordic.sv rtl/jsh_loop_mul.sv rtl/jsh_loop_regs.sv rtl/jsh_loop_filter.sv \
  rtl/jsh_loop_cn0.sv rtl/jsh_loop_cal.sv rtl/jsh_loop_units.sv rtl/jsh_loop_window.sv \
  rtl/jsh_loop_calc.sv rtl/jsh_loop_proc.sv
SRC := -f rtl/sim_macros.f $(RTL) $(UNIT_LIB) $(HERE)/tb_loop.sv

TESTS := +test=smoke +test=pullin

.PHONY: all lint loop loop_small loop_cal loop_cal_small loop_cn0 loop_jitter loop_jitter_short \
  loop_jitter_seeds loop_pullin loop_pullin_sweep loop_pullin_30 loop_pullin_profiles \
  loop_pullin_profiles_short loop_pullin_switch loop_pullin_switch_30 loop_false_lock \
  loop_false_lock_long loop_unlock loop_blank_burst loop_blank_burst_sweep \
  verilator_large verilator_small

all: lint loop loop_small loop_cal loop_cal_small loop_jitter loop_jitter_short loop_cn0 loop_pullin \
  loop_pullin_30 loop_pullin_profiles_short loop_false_lock

MACRO_MODELS := $(shell cat $(ROOT)/rtl/sim_macros.f)

# Both builds of the loop processor alone: Verilator, slang and the synthesis rules
lint:
	cd $(ROOT) && for defines in "" "-DJSH_SMALL"; do \
	  verilator --lint-only -Wall --top-module jsh_loop_proc $$defines -f rtl/sim_macros.f $(RTL) && \
	  slang --quiet -Werror --top jsh_loop_proc $$defines -f rtl/sim_macros.f $(RTL) && \
	  $(call synth_lint,jsh_loop_proc,$$defines $(RTL),$(MACRO_MODELS)) || exit 1; \
	done
	@echo PASS

loop:
	cd $(ROOT) && for seed in $(SEEDS); do for test in $(TESTS); do \
	  echo "seed $$seed $$test"; \
	  $(call sim_run,$(SRC) $$test,tb,$$seed) || exit 1; \
	done; done

loop_small:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  echo "seed $$seed small build"; \
	  $(call sim_run,-DJSH_SMALL $(SRC) +test=smoke,tb,$$seed) || exit 1; \
	done

loop_cal:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  $(call sim_run,$(SRC) +test=cal,tb,$$seed) || exit 1; \
	done

loop_cal_small:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  $(call sim_run,-DJSH_SMALL $(SRC) +test=cal,tb,$$seed) || exit 1; \
	done

loop_cn0:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  $(call sim_run,$(SRC) +test=cn0,tb,$$seed) || exit 1; \
	done

loop_jitter_short:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  $(call sim_run,$(SRC) +test=jitter +seconds=8,tb,$$seed) || exit 1; \
	done

# The jitter run over more noise realizations
loop_jitter_seeds:
	$(MAKE) loop_jitter SEEDS="$(JITTER_SEEDS)"

# PLL jitter over JITTER_SECONDS of lock per case
loop_jitter:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  $(call sim_run,$(SRC) +test=jitter +seconds=$(JITTER_SECONDS),tb,$$seed) || exit 1; \
	done

# Pull-in from acquisition results, PULLIN_TRIALS per seed and C/N0. The trial
# lines stay in the logs, and the summary runs over all seeds of one C/N0.
loop_pullin:
	mkdir -p $(WORK)
	cd $(ROOT) && failed=0; for cn0 in $(PULLIN_CN0); do \
	  for seed in $(PULLIN_SEEDS); do \
	    log=$(WORK)/$(PULLIN_TAG)_$${cn0}_$$seed.log; \
	    $(call sim_run,$(SRC) +test=pullin_acq +trials=$(PULLIN_TRIALS) +cn0=$$cn0 $(PULLIN_ARGS),tb,$$seed) \
	      > $$log 2>&1 || failed=1; \
	    grep -v '^TRIAL.*PLL after' $$log; \
	  done; \
	  for seed in $(PULLIN_SEEDS); do grep -h '^TRIAL' $(WORK)/$(PULLIN_TAG)_$${cn0}_$$seed.log; done | \
	    sed -n -e 's/.*PLL after \([0-9]*\) ms.*/\1/p' -e 's/.*no lock in.*/-1/p' | sort -n | \
	    awk -v cn0=$$cn0 -f $(HERE)/pullin_summary.awk || failed=1; \
	done; [ $$failed -eq 0 ]

# The same over more seeds, outside CI
loop_pullin_sweep:
	$(MAKE) loop_pullin PULLIN_SEEDS="$(PULLIN_SWEEP_SEEDS)"

# At 30 dB-Hz, with the weak-signal profile of the Loop processor chapter
loop_pullin_30:
	$(MAKE) loop_pullin PULLIN_CN0=30 PULLIN_TRIALS=100 PULLIN_TAG=pullin30 \
	  PULLIN_ARGS="+pll_bn=20 +fll_bn=2 +dll_bn=2 +min_percent=90"

# Pull-in with the meander unit's switch to 10 ms windows
loop_pullin_switch:
	$(MAKE) loop_pullin PULLIN_TAG=switch PULLIN_ARGS="+switch"

loop_pullin_switch_30:
	$(MAKE) loop_pullin PULLIN_CN0=30 PULLIN_TRIALS=100 PULLIN_TAG=switch30 \
	  PULLIN_ARGS="+switch +pll_bn=20 +fll_bn=2 +dll_bn=2 +min_percent=90"

# Other loop orders, FLL bandwidths and sample rates than loop_pullin's
PROFILES := order3:+order=3,+pll_bn=18 fll5:+fll_bn=5 fs8:+fs_mhz=8 fs40:+fs_mhz=40

loop_pullin_profiles:
	failed=0; for profile in $(PROFILES); do \
	  echo "profile $${profile%%:*}"; \
	  $(MAKE) --no-print-directory loop_pullin PULLIN_CN0="$(PROFILE_CN0)" PULLIN_TRIALS=$(PROFILE_TRIALS) \
	    PULLIN_TAG=$(PROFILE_TAG)_$${profile%%:*} PULLIN_ARGS="$$(echo $${profile#*:} | tr , ' ')" || failed=1; \
	done; [ $$failed -eq 0 ]

loop_pullin_profiles_short:
	$(MAKE) loop_pullin_profiles PROFILE_TRIALS=100 PROFILE_CN0=35 PROFILE_TAG=short

# Blanking bursts on channels in PLL at 40 and 35 dB-Hz: whole epochs, half-epochs and
# 10% and 60% pulse trains
BURST_SEEDS ?= 1 2 3
BURST_SWEEP_SEEDS ?= 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19
BURST_ARGS ?=

loop_blank_burst:
	cd $(ROOT) && failed=0; for seed in $(BURST_SEEDS); do \
	  echo "seed $$seed"; \
	  $(call sim_run,$(SRC) +test=blank_burst $(BURST_ARGS),tb,$$seed) || failed=1; \
	done; [ $$failed -eq 0 ]

loop_blank_burst_sweep:
	$(MAKE) loop_blank_burst BURST_SEEDS="$(BURST_SWEEP_SEEDS)" BURST_ARGS="+train_ms=1000"

# 100 Hz steps at 35 dB-Hz in PLL, UNLOCK_STEPS of them per seed
UNLOCK_STEPS ?= 100

loop_unlock:
	cd $(ROOT) && for seed in $(SEEDS); do \
	  $(call sim_run,$(SRC) +test=unlock +steps=$(UNLOCK_STEPS),tb,$$seed) || exit 1; \
	done

# Noise alone: any frequency lock fails. Four seeds of 1000 s bound the rate below 1e-3 per s.
loop_false_lock:
	cd $(ROOT) && $(call sim_run,$(SRC) +test=false_lock +seconds=$(FALSE_LOCK_SECONDS),tb,1)

loop_false_lock_long:
	cd $(ROOT) && for seed in $(FALSE_LOCK_SEEDS); do \
	  $(call sim_run,$(SRC) +test=false_lock +seconds=1000,tb,$$seed) || exit 1; \
	done

# The same testbench in Verilator, which later measures coverage
VERILATOR_TESTS := smoke pullin cal

verilator_large verilator_small: verilator_%:
	mkdir -p $(WORK)
	cd $(ROOT) && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb $(if $(filter small,$*),-DJSH_SMALL) -Mdir $(WORK)/verilator_$* -j 2 $(SRC) \
	  > $(WORK)/verilator_$*.build.log 2>&1 || { tail -20 $(WORK)/verilator_$*.build.log; exit 1; }
	for seed in $(SEEDS); do for test in $(VERILATOR_TESTS); do \
	  $(WORK)/verilator_$*/Vtb +test=$$test +seed=$$seed > $(WORK)/verilator_$*.$$test.$$seed.log 2>&1; \
	  status=$$?; tail -2 $(WORK)/verilator_$*.$$test.$$seed.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(WORK)/verilator_$*.$$test.$$seed.log || exit 1; \
	done; done
	@echo PASS
