# jsh_fft testbench: make random struct gaps reset roundtrip scales lint verilator
#
# Each target draws frames with fft_tb.py (NumPy and the bit-exact model of
# fft_model.py), runs tb_fft in the simulator, which checks every output bit, the order,
# o_last and the latency, then checks the float error against NumPy's FFT.

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/fft
SEEDS ?= 1 2
FRAMES ?= 12
HERE := dv/unit/fft

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/verilator.mk

SIM_FLAGS += --timescale 1ns/1ps

RTL := rtl/jsh_acq_pkg.sv rtl/common/jsh_ram_1r1w.sv rtl/common/jsh_reset_seen.sv rtl/jsh_fft_twiddle_rom.sv \
  rtl/jsh_fft_bf.sv rtl/jsh_fft_twiddle.sv rtl/jsh_fft.sv
SRC := rtl/jsh_pkg.sv -f rtl/sim_macros.f $(RTL) $(HERE)/tb_fft.sv
PY := python3 $(HERE)/fft_tb.py

# Scales per target: forward, inverse, round-trip inverse
SCALES_default := 0x3FF 0x3FF 0x000
SCALES_scales := 0x3C0 0x0FF 0x000
SCALES_mixed := 0x2AA 0x155 0x000
SCALES_roundtrip := 0x3E0 0x3E0 0x3E0
SCALES_narrow := 0x155 0x3F0 0x000
SCALES_overflow := 0x000 0x000 0x000
DATA_W_narrow := 12
dw = $(or $(DATA_W_$(1)),16)

# $(call run_one,TEST,SCALES,EXTRA) for every seed
define run_one
	cd $(ROOT) && for seed in $(SEEDS); do \
	  w=$(WORK)/$(1)_$$seed; \
	  set -- $(2); \
	  $(PY) gen --test $(3) --seed $$seed --frames $(FRAMES) --work $$w --data-w $(call dw,$(1)) \
	    --fwd-scale $$1 --inv-scale $$2 --rt-scale $$3 $(4) || exit 1; \
	  $(call sim_run,-DFWD_SCALE=10\'h$${1#0x} -DINV_SCALE=10\'h$${2#0x} -DRT_SCALE=10\'h$${3#0x} \
	    -DDATA_W=$(call dw,$(1)) $(5) $(SRC) +work=$$w,tb_fft,$$seed) > $$w/sim.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL|ERROR)' $$w/sim.log | head -20; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $$w/sim.log || { tail -20 $$w/sim.log; echo "FAIL: seed $$seed"; exit 1; }; \
	  $(PY) check --test $(3) --seed $$seed --work $$w --data-w $(call dw,$(1)) \
	    --fwd-scale $$1 --inv-scale $$2 --rt-scale $$3 $(4) || exit 1; \
	done
endef

TESTS := random struct gaps reset scales mixed roundtrip narrow overflow

.PHONY: all $(TESTS) lint verilator

all: $(TESTS) lint verilator

random struct gaps reset:
	$(call run_one,$@,$(SCALES_default),$@)
	@echo PASS

scales mixed narrow:
	$(call run_one,$@,$(SCALES_$@),random)
	@echo PASS

# Out of the contract on purpose (full-scale DC, no stage scaled): the outputs
# still match the model, which wraps as the specification says, and the
# overflow assertion must fire
overflow:
	cd $(ROOT) && w=$(WORK)/overflow; \
	  $(PY) gen --test overflow --seed 1 --frames 3 --work $$w --overflow \
	    --fwd-scale 0x000 --inv-scale 0x000 --rt-scale 0x000 || exit 1; \
	  $(call sim_run,-DFWD_SCALE=10\'h000 -DINV_SCALE=10\'h000 $(SRC) +work=$$w,tb_fft,1) \
	    > $$w/sim.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] && grep -q '^PASS' $$w/sim.log && grep -q 'a_no_overflow' $$w/sim.log \
	    && ! grep -q 'ERROR at cycle' $$w/sim.log; then \
	    echo "overflow: wrapped outputs bit-exact and a_no_overflow fired"; \
	  else tail -20 $$w/sim.log; echo "FAIL: overflow"; exit 1; fi
	@echo PASS

roundtrip:
	$(call run_one,$@,$(SCALES_roundtrip),roundtrip,--roundtrip,-DROUND_TRIP)
	@echo PASS

# Lint (Verilator, slang) and synthesis elaboration of the builds in
# fft_lint_top, and of the testbench
MACRO_MODELS := $(shell cat $(ROOT)/rtl/sim_macros.f)
LINT_SRC := rtl/jsh_pkg.sv $(RTL) $(HERE)/fft_lint_top.sv

lint:
	cd $(ROOT) && verilator --lint-only -Wall --top-module fft_lint_top -f rtl/sim_macros.f $(LINT_SRC)
	cd $(ROOT) && slang --quiet -Werror --top fft_lint_top -f rtl/sim_macros.f $(LINT_SRC)
	cd $(ROOT) && $(call synth_lint,fft_lint_top,$(LINT_SRC),$(MACRO_MODELS))
	cd $(ROOT) && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing --top-module tb_fft \
	  --timescale 1ns/1ps $(SRC)
	@echo PASS

# The same testbench in Verilator, which later measures coverage: one seed of
# the mixed frames with gaps, resets and the round trip
VWORK := $(WORK)/verilator

verilator:
	mkdir -p $(VWORK)
	cd $(ROOT) && $(PY) gen --test reset --seed 1 --frames 8 --work $(VWORK)/run \
	  --fwd-scale 0x3E0 --inv-scale 0x3E0 --rt-scale 0x3E0 --roundtrip
	cd $(ROOT) && $(VERILATOR_TB) \
	  --timescale 1ns/1ps --top-module tb_fft -Mdir $(VWORK)/obj -j 4 \
	  -DFWD_SCALE=10\'h3E0 -DINV_SCALE=10\'h3E0 -DRT_SCALE=10\'h3E0 -DROUND_TRIP $(SRC) \
	  > $(VWORK)/build.log 2>&1 || { tail -20 $(VWORK)/build.log; exit 1; }
	$(VWORK)/obj/Vtb_fft +work=$(VWORK)/run +verilator+seed+1 > $(VWORK)/run.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL|ERROR)' $(VWORK)/run.log | head; tail -3 $(VWORK)/run.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(VWORK)/run.log
	cd $(ROOT) && $(PY) check --test reset --seed 1 --work $(VWORK)/run \
	  --fwd-scale 0x3E0 --inv-scale 0x3E0 --rt-scale 0x3E0 --roundtrip
	@echo PASS
