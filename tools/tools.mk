# Team tool command lines, included by the Makefile and the unit testbench makefiles

# Simulator: $(call sim_run,SOURCES,TOP,SEED) compiles and runs in one step and
# exits nonzero on $error, $fatal or a failed assertion.
SIM_FLAGS ?=
sim_run = poppy sim $(SIM_FLAGS) $(1) --top $(2) --seed $(3)

# Simulator flags for a netlist with the cell models: zero delay, no checks
SIM_GATE_FLAGS := -nospecify

# Synthesis lint: $(call synth_lint,TOP,SOURCES,MACRO_MODELS) refuses latches,
# combinational loops and undriven or multiply driven nets. The macro models are
# trusted and not judged.
synth_lint = gatesyn lint --top $(1) --rules chip --no-latches $(foreach model,$(3),--ours $(model)) $(2)

# Synthesis: $(call synth_run,TOP,LIBERTY_FILES,SDC,NETLIST,SOURCES)
synth_run = gatesyn --top $(1) $(foreach lib,$(2),--lib $(lib)) --sdc $(3) --same-polarity -o $(4) $(5)

TOOL_VERSIONS = poppy --version && gatesyn --version && laypnr -version && eqcheck --version

# Simulator flags for a random start state: $(call sim_random_start,SEED,MODULES)
sim_random_start = --two-state=random:$(1) $(foreach module,$(2),--two-state-module $(module))
