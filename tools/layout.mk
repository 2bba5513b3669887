# Tool command lines of make pnr, used by syn/layout.mk

# The router, which runs the flow's own scripts in place of openroad
LAYOUT_EXE := $(shell command -v laypnr)

# Synthesis of one unit for layout, keeping the stages for the equivalence
# check: $(call layout_synth,TOP,SOURCES,RESETS,FOLDER)
layout_synth = gatesyn --top $(1) $(foreach lib,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),--lib $(lib)) \
  $(foreach cell,$(DONT_USE_CELLS),--dont-use '$(cell)') --sdc syn/layout.sdc --same-polarity \
  $(foreach reset,$(3),--reset $(reset)) --threads $(SYNTH_THREADS) --stages $(4)/stages \
  --stat $(4)/stat.txt -o $(4)/netlist.v $(2) 2> $(4)/synth.log \
  || { grep -h '^ERROR' $(4)/synth.log; exit 1; }; \
  ! grep -h '^\(ERROR\|Warning\): \[SDC-' $(4)/synth.log

# Equivalence of a netlist with the RTL:
# $(call layout_equiv,FOLDER,TOP,NETLIST,STAGES,CLOCKS,SOURCES)
layout_equiv = tools/equiv_netlist.sh $(1) $(2) $(3) $(4) '$(5)' \
  '$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)' -- $(6)
