# Layout of one design unit on ASAP7, from its synthesized netlist. The pnr
# target passes LAYOUT_UNIT, LAYOUT_NETLIST, LAYOUT_LEF_DIR and
# LAYOUT_UTILIZATION.

LAYOUT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export LAYOUT_UNIT

export VERILOG_FILES = $(LAYOUT_NETLIST)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_ROOT)/syn/layout.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros, every shape that the RAM wrapper can choose. The pnr target gives
# copies of their LEFs with the supply rails kept clear of the pins
# (syn/macro_lef.py).
LAYOUT_MACROS := $(basename $(notdir $(shell cat $(LAYOUT_ROOT)/rtl/sim_macros.f)))
LAYOUT_LEF_DIR ?= $(PLATFORM_DIR)/lef
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(LAYOUT_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export MACRO_EXTENSION = 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
LAYOUT_UTILIZATION ?= 40
export CORE_UTILIZATION = $(LAYOUT_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Hooks: resets timed from clock tree synthesis on, and the sign-off report
export PRE_CTS_TCL = $(LAYOUT_ROOT)/syn/layout_resets.tcl
export POST_CTS_TCL = $(LAYOUT_ROOT)/syn/layout_hold.tcl
export LAYOUT_HOLD_BUFFER_PERCENT
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/layout_report.tcl
