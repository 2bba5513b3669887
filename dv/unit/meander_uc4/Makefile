# Use case 4: string time of the meander unit from sample-level or dump-level dumps
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

SEED ?= 1
BUILD ?= large
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/unit/meander_uc4
SIGNAL_MS ?= 10000
TRUTH_OPTIONS ?=
PLUSARGS ?=

DEFINES_small := +define+JSH_SMALL
DEFINES_large :=
SOURCES := $(DEFINES_$(BUILD)) $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/jsh_mtm_pkg.sv $(ROOT)/rtl/common/jsh_sync_fifo.sv \
	$(ROOT)/rtl/common/jsh_ram_1r1w.sv $(ROOT)/rtl/common/jsh_reset_seen.sv $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f)) \
	$(ROOT)/rtl/jsh_mtm_sync.sv $(ROOT)/rtl/jsh_mtm_symbol.sv $(ROOT)/rtl/jsh_mtm_regs.sv \
	$(ROOT)/rtl/jsh_meander.sv $(UNIT_LIB) +incdir+$(ROOT)/dv/model $(ROOT)/dv/model/jsh_model_pkg.sv \
	+incdir+$(CURDIR) tb_meander_uc4.sv

.PHONY: uc4 dumps dumps_seeds phase_jump string_limit wrap_sync edge flip flip_tol0 polarity restart misses events overflow epoch_high epoch_wrap tolerance_high sync_first sync_strict miss_zero reset reset_one sweep sweep_runs

# One seed: the truth, then the run
define run_seed
	mkdir -p $(WORK)
	python3 $(ROOT)/dv/scripts/gen_strings.py --seed $(1) --duration-ms $(2) $(3) \
	  -o $(WORK)/truth_$(4)_$(1).txt
	$(call sim_run,$(SOURCES) +TRUTH=$(WORK)/truth_$(4)_$(1).txt +SEED=$(1) +SIGNAL_MS=$(2) \
	  +TEST=$(4) $(5),tb_meander_uc4,$(1))
endef

uc4:
	$(call run_seed,$(SEED),$(SIGNAL_MS),$(TRUTH_OPTIONS),uc4,$(PLUSARGS))

# Two satellites per C/N0 for six strings from the dump-level signal model, 80% output readiness
DUMP_CN0 := 25 25 30 30 35 35 40 40 45 45

dumps:
	$(call run_seed,$(SEED),12000,--cn0 $(DUMP_CN0),dumps,+DUMP_LEVEL +READY_PCT=80 \
	  +PHASE_LOCK_MS=400 +PHASE_LOCK_DROP_PCT=1 +MUST_LOCK $(PLUSARGS))

dumps_seeds:
	$(MAKE) --no-print-directory sweep SEEDS="1 2 3 4 5 6 7 8" SWEEP_TARGET=dumps SWEEP_NAME=dumps

edge:
	$(call run_seed,$(SEED),6000,--cn0 40 45 --alternate,edge,)

flip:
	$(call run_seed,$(SEED),7000,--cn0 40 45 --flip-mark,flip,)

flip_tol0:
	$(call run_seed,$(SEED),7000,--cn0 40 45 --flip-mark,flip_tol0,+TOL=0)

polarity:
	$(call run_seed,$(SEED),6000,--cn0 35 45 --inverted,polarity,)

restart:
	$(call run_seed,$(SEED),10000,--cn0 45,restart,+RESTART_MS=5300)

misses:
	$(call run_seed,$(SEED),9000,--cn0 40 45 --bad-marks 2 3,misses,)

events:
	$(call run_seed,$(SEED),5000,--cn0 35 40 45 45,events,+COAST_PCT=3 +LOST_MS=3000 +CAL_SAT=2)

overflow:
	$(call run_seed,$(SEED),1000,--cn0 45 45 45 45 45,overflow,+NO_POLL)

# Epoch fields near the top of their range, first without the wrap at 2^32, then with it 5 s
# in, after string lock, and last with it at the sync dump of six channels
epoch_high:
	$(call run_seed,$(SEED),7000,--cn0 40 45,epoch_high,+EPOCH_BASE=4294950000 +HOLD_LOCK)

epoch_wrap:
	$(call run_seed,$(SEED),8000,--cn0 40 45,epoch_wrap,+EPOCH_BASE=4294962296 +HOLD_LOCK +LOCK_AT_WRAP)

wrap_sync:
	$(call run_seed,$(SEED),6000,--cn0 40 40 40 45 45 45,wrap_sync,+DUMP_LEVEL +EPOCH_BASE=4294967093 +HOLD_LOCK)

# Returns to bit sync: the symbol timing moves by 5 ms after a string boundary, so the histogram
# contradicts the phase held, and flipped marks at tolerance 0 never lock, so the string limit
# gives up a true phase after 1,000 symbols
phase_jump:
	$(call run_seed,$(SEED),8000,--cn0 40 45,phase_jump,+DUMP_LEVEL +JUMP_MS=3000 +RETURNS=1 +RETURN_CAUSE=0)

string_limit:
	$(call run_seed,$(SEED),12000,--cn0 40 45 --flip-mark,string_limit,+DUMP_LEVEL +TOL=0 +RETURNS=1 +RETURN_CAUSE=1)

# Core reset in traffic and accesses in the first cycle after it, low at 7 edges or at one
reset:
	$(call run_seed,$(SEED),1000,--cn0 40 45,reset,+RESET_PROBE)

reset_one:
	$(call run_seed,$(SEED),1000,--cn0 40 45,reset_one,+RESET_PROBE +RESET_EDGES=1)

# Settings away from reset: sync at the first compared dump with every profile's length,
# a strict decision, and a miss limit of 0 (taken as 1)
sync_first:
	$(call run_seed,$(SEED),3000,--cn0 35 40 45 45,sync_first,+SYNC_WORD=0 +COH_WORD=0A52 +MODEL_ONLY)

sync_strict:
	$(call run_seed,$(SEED),7000,--cn0 35 40 45,sync_strict,+SYNC_WORD=40080032 +COH_WORD=0A52)

miss_zero:
	$(call run_seed,$(SEED),9000,--cn0 40 45 --bad-marks 2,miss_zero,+MARK_WORD=3)

# Tolerances of 15 and more find a mark on every symbol, so only the model can judge
tolerance_high:
	$(call run_seed,$(SEED),3000,--cn0 45 --flip-mark,tolerance_high,+TOL=20 +MODEL_ONLY)

# Seed sweep for the rates (make -j2 sweep SEEDS="..."); CI runs four seeds of it
SEEDS ?= $(shell seq 1 60)
SWEEP_TARGET ?= uc4
SWEEP_NAME ?= sweep
SWEEP_LOGS := $(foreach seed,$(SEEDS),$(WORK)/$(SWEEP_NAME)/seed_$(seed).log)

sweep:
	rm -rf $(WORK)/$(SWEEP_NAME)
	$(MAKE) --no-print-directory sweep_runs SEEDS="$(SEEDS)" SWEEP_TARGET=$(SWEEP_TARGET)
	python3 $(ROOT)/dv/scripts/uc4_rates.py $(SWEEP_LOGS)

sweep_runs: $(SWEEP_LOGS)

$(WORK)/$(SWEEP_NAME)/seed_%.log:
	mkdir -p $(dir $@)
	$(MAKE) --no-print-directory $(SWEEP_TARGET) SEED=$* > $@.part 2>&1; mv $@.part $@
