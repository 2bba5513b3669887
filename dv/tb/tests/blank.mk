# Pulse blanker figure: C/N0 loss under a pulse train, blanker on and off, against the same
# seed without pulses: make -C dv/tb -f tests/blank.mk loss [SEEDS="1 2 3 4"] [JOBS=2]

include Makefile

SEEDS ?= 1 2 3 4
JOBS ?= 2
LOSS_MS ?= 20
LOSS_DIR = $(BUILD_DIR)/blank_loss
LOSS_RUNS := clean on off

LOSS_ARGS_clean = +BLANK=0
LOSS_ARGS_on = +BLANK=1 +PULSES=$(LOSS_DIR)/pulses_$(1).txt
LOSS_ARGS_off = +BLANK=0 +PULSES=$(LOSS_DIR)/pulses_$(1).txt

.PHONY: loss loss_runs

# Every run goes to the end, and the script fails when any of them failed
loss:
	rm -rf $(LOSS_DIR)
	$(MAKE) -f tests/blank.mk -j $(JOBS) loss_runs
	python3 $(ROOT)/dv/scripts/blank_loss.py --dir $(LOSS_DIR) --seeds $(SEEDS)

$(LOSS_DIR)/scenario_%.scn:
	mkdir -p $(LOSS_DIR)
	python3 $(ROOT)/dv/scripts/gen_scenario.py --seed $* --cn0-min 40 --cn0-max 40 \
	  --duration-ms $(LOSS_MS) -o $@

$(LOSS_DIR)/pulses_%.txt:
	mkdir -p $(LOSS_DIR)
	python3 $(ROOT)/dv/scripts/pulse_train.py --seed $* -o $@

# One run: $(call loss_run,RUN,SEED)
define loss_run
$(LOSS_DIR)/$(1)_$(2).txt: $(LOSS_DIR)/scenario_$(2).scn $(LOSS_DIR)/pulses_$(2).txt
	cd $(ROOT) && $(call sim_run,$(SRC) +TEST=blank_loss +SEED=$(2) +SIGNAL_MS=$(LOSS_MS) \
	  +SCENARIO=$(LOSS_DIR)/scenario_$(2).scn +DUMPS=$$@ $(call LOSS_ARGS_$(1),$(2)),tb,$(2)) \
	  > $(LOSS_DIR)/$(1)_$(2).log 2>&1; echo $$$$? > $(LOSS_DIR)/$(1)_$(2).status
endef

$(foreach seed,$(SEEDS),$(foreach run,$(LOSS_RUNS),$(eval $(call loss_run,$(run),$(seed)))))

loss_runs: $(foreach seed,$(SEEDS),$(foreach run,$(LOSS_RUNS),$(LOSS_DIR)/$(run)_$(seed).txt))
