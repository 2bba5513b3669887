# Synthesis of each build at the slow corner: make synth, synth-large, synth-small

include syn/libraries.mk

SYNTH_THREADS ?= 4
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_SDC := syn/constraints.sdc
SYNTH_RESETS := i_rst_n i_adc_rst_n

.PHONY: synth synth-libraries $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

synth-libraries:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, so the ASAP7 platform cannot be found"; exit 1; }
	@for lib in $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS); do \
	  test -f $$lib || { echo "synth: missing Liberty file $$lib"; exit 1; }; \
	done

# The run writes every report before it fails on a missed clock, and the notes
# that gatesyn prints on its layout estimate are checked here as well.
$(addprefix synth-,$(BUILDS)): synth-%: synth-libraries
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*/reports
	@out=$(SYNTH_DIR)/$*; start=$$(date +%s); \
	SYNTH_TOP=$(TOP) \
	SYNTH_FLIST=$(FLIST_$*) \
	SYNTH_DEFINES="$(patsubst -D%,%,$(DEFINES_$*))" \
	SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_LIBS="$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_RESETS="$(SYNTH_RESETS)" \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_STAGES=$(SYNTH_STAGES) \
	SYNTH_OUT=$$out \
	gatesyn tools/synth.tcl > $$out/synth.out 2> $$out/synth.log; \
	status=$$?; \
	echo "wall_s $$(( $$(date +%s) - start ))" >> $$out/reports/summary.txt; \
	grep -h '^\(ERROR\|Warning\): \[SDC-' $$out/synth.log && status=1; \
	if grep -h '^Note: \[FLOW-040\]' $$out/synth.log > $$out/reports/estimate_note.txt; then \
	  grep -q 'missed by' $$out/reports/estimate_note.txt && status=1; \
	else \
	  echo "synth: the log of $* has no layout estimate (FLOW-040)"; status=1; \
	fi; \
	grep -h '^Note: \[FLOW-042\]' $$out/synth.log && status=1; \
	echo "synth-$*:"; cat $$out/reports/summary.txt $$out/reports/estimate_note.txt; \
	if [ $$status -ne 0 ]; then echo "synth-$*: FAIL (see $$out/synth.log)"; grep -h '^ERROR\|synth.tcl' $$out/synth.log; fi; \
	exit $$status

# Equivalence of one unit's netlist with its RTL. eqcheck wants the netlist in
# a folder below the one it runs in, so the inputs go to work/ there. The
# reference reads the macro Liberty files too, so that a macro is a box with
# the pins of the netlist's macro and the check can end with an answer.
EQUIV_UNIT ?= jsh_tic_gen
EQUIV_SOURCES ?= rtl/jsh_pkg.sv rtl/jsh_tic_gen.sv
EQUIV_DIR = $(SYNTH_DIR)/equiv/$(EQUIV_UNIT)
comma := ,

.PHONY: synth-equiv

synth-equiv: synth-libraries
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/work
	gatesyn --top $(EQUIV_UNIT) $(addprefix --lib ,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)) \
	  $(foreach cell,$(DONT_USE_CELLS),--dont-use '$(cell)') --sdc syn/unit.sdc --same-polarity \
	  --reset i_rst_n --threads $(SYNTH_THREADS) --stages $(EQUIV_DIR)/work/stages \
	  --stat $(EQUIV_DIR)/stat.txt -o $(EQUIV_DIR)/work/net.v $(EQUIV_SOURCES) 2> $(EQUIV_DIR)/synth.log \
	  || { grep -h '^ERROR' $(EQUIV_DIR)/synth.log; exit 1; }
	@! grep -h '^\(ERROR\|Warning\): \[SDC-' $(EQUIV_DIR)/synth.log
	gatesyn ref --top $(EQUIV_UNIT) $(addprefix --lib ,$(ADDITIONAL_LIBS)) --findings $(EQUIV_DIR)/findings.txt \
	  -o $(EQUIV_DIR)/work/ref.v $(EQUIV_SOURCES) 2> $(EQUIV_DIR)/ref.log \
	  || { grep -h '^ERROR' $(EQUIV_DIR)/ref.log; exit 1; }
	@if grep -v '^\(wire\|module\|file\|memory\|box\) ' $(EQUIV_DIR)/findings.txt; then \
	  echo "synth-equiv: the reference has findings that the job does not handle"; exit 1; fi
	@{ echo "input_paths:"; \
	  echo "  - ['work/ref.v', 'work/ref.v.boxes']"; \
	  echo "  - ['work/net.v', 'work/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQUIV_UNIT)'"; \
	  echo "verilog_design2_top: '$(EQUIV_UNIT)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['work/stages']"; \
	  echo "budget_wall_s: 600"; \
	} > $(EQUIV_DIR)/job.yaml
	cd $(EQUIV_DIR) && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; grep -h 'Verdict' eqcheck.log || echo "synth-equiv: eqcheck gave no verdict"; exit $$status

# Equivalence of a whole build. The RTL reads some arrays past their end, where
# simulation gives x, so an x of the RTL may stand for any value (golden_x
# dont_care). With several clocks the control rule is off, so glitches and
# clock crossings are not checked here.
EQUIV_CLOCKS_large := 'i_clk', 'i_adc_clk[0]', 'i_adc_clk[1]'
EQUIV_CLOCKS_small := 'i_clk', 'i_adc_clk[0]'

# Wall-clock budget of the proof, after which eqcheck stops without an answer
EQUIV_BUDGET_S ?= 1800

.PHONY: $(addprefix synth-equiv-,$(BUILDS))

$(addprefix synth-equiv-,$(BUILDS)): synth-equiv-%: synth-libraries
	rm -rf $(SYNTH_DIR)/equiv/$*
	mkdir -p $(SYNTH_DIR)/equiv/$*/work
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) synth-$* SYNTH_STAGES=$(SYNTH_DIR)/equiv/$*/work/stages
	test -f $(SYNTH_DIR)/$*/netlist.v
	cp $(SYNTH_DIR)/$*/netlist.v $(SYNTH_DIR)/equiv/$*/work/net.v
	gatesyn ref --top $(TOP) $(DEFINES_$*) -f $(FLIST_$*) $(addprefix --lib ,$(ADDITIONAL_LIBS)) \
	  --findings $(SYNTH_DIR)/equiv/$*/findings.txt -o $(SYNTH_DIR)/equiv/$*/work/ref.v \
	  2> $(SYNTH_DIR)/equiv/$*/ref.log || { grep -h '^ERROR' $(SYNTH_DIR)/equiv/$*/ref.log; exit 1; }
	@if grep -v '^\(wire\|module\|file\|memory\|box\|warning\|x\) ' $(SYNTH_DIR)/equiv/$*/findings.txt; then \
	  echo "synth-equiv-$*: the reference has findings that the job does not handle"; exit 1; fi
	@{ echo "input_paths:"; \
	  echo "  - ['work/ref.v', 'work/ref.v.boxes']"; \
	  echo "  - ['work/net.v', 'work/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(EQUIV_CLOCKS_$*)]"; \
	  echo "control_rule: off"; \
	  echo "hints: ['work/stages']"; \
	  echo "threads: $(SYNTH_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
	} > $(SYNTH_DIR)/equiv/$*/job.yaml
	cd $(SYNTH_DIR)/equiv/$* && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; grep -h 'Verdict' eqcheck.log || echo "synth-equiv-$*: eqcheck gave no verdict"; exit $$status
