# Layout of each design unit, from synthesis to a routed and proved netlist:
# make pnr, or make pnr-UNIT for one

LAYOUT_DIR ?= $(BUILD_DIR)/pnr

# Units at the large build's sizes, and those too large for one layout at
# the small build's sizes
LAYOUT_UNITS := host_regs axi_master event_merge cal_gen sample_in meas \
  meander acq_front nco_bank cal_seq loop_proc corr_lane fft_corr lane_sched
LAYOUT_SMALL_UNITS := lane_sched fft_corr

# Ports of the ADC domain
LAYOUT_ADC_UNITS := cal_gen sample_in

# Core area used by cells, in percent. Units with macros get more room, since
# the router needs space at the macro pins.
LAYOUT_UTILIZATION := 40
LAYOUT_MACRO_UTILIZATION := 25
LAYOUT_MACRO_UNITS := sample_in event_merge meander acq_front meas loop_proc lane_sched fft_corr

layout_defines = $(if $(filter $(1),$(LAYOUT_SMALL_UNITS)),-DJSH_SMALL)
layout_flist = $(if $(filter $(1),$(LAYOUT_SMALL_UNITS)),$(FLIST_small),$(FLIST_large))
layout_clocks = i_clk $(if $(filter $(1),$(LAYOUT_ADC_UNITS)),i_adc_clk)
layout_resets = i_rst_n $(if $(filter $(1),$(LAYOUT_ADC_UNITS)),i_adc_rst_n)
layout_utilization = $(if $(filter $(1),$(LAYOUT_MACRO_UNITS)),$(LAYOUT_MACRO_UTILIZATION),$(LAYOUT_UTILIZATION))

# Units whose hold repair needs more buffers than the flow allows, with the
# share of cells that the extra repair may add (syn/layout_hold.tcl)
LAYOUT_HOLD_UNITS := event_merge
LAYOUT_HOLD_BUFFER_PERCENT := 50
layout_hold_percent = $(if $(filter $(1),$(LAYOUT_HOLD_UNITS)),$(LAYOUT_HOLD_BUFFER_PERCENT))

.PHONY: pnr $(addprefix pnr-,$(LAYOUT_UNITS))

pnr: $(addprefix pnr-,$(LAYOUT_UNITS))

# The flow starts from the netlist of synthesis, given as its own result, so
# that it reruns nothing of its synthesis step. Its makefile runs one step at
# a time, whatever make pnr was given, since some steps write files that no
# rule names.
$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%: synth-libraries
	@test -n "$(LAYOUT_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	rm -rf $(LAYOUT_DIR)/$*
	mkdir -p $(LAYOUT_DIR)/$*/synth $(LAYOUT_DIR)/$*/flow/results/asap7/jsh_$*/base
	$(call layout_synth,jsh_$*,$(call layout_defines,$*) -f $(call layout_flist,$*),$(call layout_resets,$*),$(LAYOUT_DIR)/$*/synth)
	mkdir -p $(LAYOUT_DIR)/$*/lef
	for macro in $(MACRO_NAMES); do \
	  python3 syn/macro_lef.py $(PLATFORM_DIR)/lef/$$macro.lef $(LAYOUT_DIR)/$*/lef/$$macro.lef || exit 1; \
	done
	cp $(LAYOUT_DIR)/$*/synth/netlist.v $(LAYOUT_DIR)/$*/flow/results/asap7/jsh_$*/base/1_2_yosys.v
	cp syn/layout.sdc $(LAYOUT_DIR)/$*/flow/results/asap7/jsh_$*/base/1_2_yosys.sdc
	cd $(LAYOUT_DIR)/$*/flow && MAKEFLAGS= MFLAGS= $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
	  -o $(LAYOUT_DIR)/$*/flow/results/asap7/jsh_$*/base/1_2_yosys.v \
	  -o $(LAYOUT_DIR)/$*/flow/results/asap7/jsh_$*/base/1_2_yosys.sdc \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=2 \
	  LAYOUT_UNIT=jsh_$* LAYOUT_NETLIST=$(LAYOUT_DIR)/$*/synth/netlist.v LAYOUT_LEF_DIR=$(LAYOUT_DIR)/$*/lef \
	  LAYOUT_UTILIZATION=$(call layout_utilization,$*) \
	  LAYOUT_HOLD_BUFFER_PERCENT=$(call layout_hold_percent,$*) > $(LAYOUT_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(LAYOUT_DIR)/$*/flow.log; exit 1; }
	$(call layout_equiv,$(LAYOUT_DIR)/$*/equiv,jsh_$*,$(LAYOUT_DIR)/$*/flow/results/asap7/jsh_$*/base/6_final.v,$(LAYOUT_DIR)/$*/synth/stages,$(call layout_clocks,$*),$(call layout_defines,$*) -f $(call layout_flist,$*))
	python3 syn/check_layout.py $(LAYOUT_DIR)/$*/flow/reports/asap7/jsh_$*/base
