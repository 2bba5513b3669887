# Gate-level tests of a synthesized netlist, outside CI since each needs a
# synthesis run first: make synth-small, then make -C dv/gate reset_x track
# BUILD=small (the same for large). The calibration tests that hold the input
# FIFO (cal_late_marker, cal_late_marker_next) are not run at gate level.

ROOT := $(abspath ../..)
BUILD_DIR ?= $(ROOT)/build
BUILD ?= small
SEED ?= 1
NETLIST ?= $(BUILD_DIR)/synth/$(BUILD)/netlist.v

include $(ROOT)/tools/tools.mk

SIM_FLAGS += --timescale 1ns/1ps $(SIM_GATE_FLAGS)

# Cell models of the platform, RVT only as in synthesis, and empty modules for
# the cells that have no function
CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELLS = $(sort $(wildcard $(CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(CELL_DIR)/empty.v

DEFINES_small := +define+JSH_SMALL
DEFINES_large :=

# The testbench leaves out its force on the input FIFO, a name inside the RTL
GATE_DEFINES := +define+JSH_GATE

PACKAGES = $(shell grep '_pkg\.sv' $(ROOT)/rtl/jsh_$(BUILD).f)
GATE_SRC = $(DEFINES_$(BUILD)) $(GATE_DEFINES) $(PACKAGES) $(CELLS) -f rtl/sim_macros.f $(NETLIST)

.PHONY: all reset_x track netlist

all: reset_x track

netlist:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set, so the cell models cannot be found"; exit 1; }
	@test -f $(NETLIST) || { echo "gate: no netlist $(NETLIST), run make synth-$(BUILD) first"; exit 1; }

# Every control output known from late in the reset on, all registers at x
reset_x: netlist
	cd $(ROOT) && $(call sim_run,$(GATE_SRC) dv/gate/tb_reset_x.sv,tb_reset_x,$(SEED))

# One tracking test of the top-level testbench on the netlist
track: netlist
	cd $(ROOT) && $(call sim_run,$(GATE_SRC) -f dv/tb/tb.f +TEST=one_channel +SEED=$(SEED),tb,$(SEED))
