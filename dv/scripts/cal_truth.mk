# Truth table of the Bias calibration chapter: make -j4 -f dv/scripts/cal_truth.mk cal_truth_table
# Each part runs one signal on one band over the ADC widths and seeds 1 to 3, and takes
# about 20 minutes; the table is the parts one after the other.
# The 2-bit variants of the chapter: make -j4 -f dv/scripts/cal_truth.mk cal_truth_variants
# The same at 40 MS/s in two batches of 7: make -j4 -f dv/scripts/cal_truth.mk cal_truth_batch40

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build
TRUTH_DIR := $(BUILD_DIR)/cal_truth
TRUTH := OPENBLAS_NUM_THREADS=1 python3 $(ROOT)/dv/scripts/cal_truth.py
PARTS := release_0 release_1 offset_0 offset_1

.PHONY: cal_truth_table $(PARTS)

cal_truth_table: $(PARTS)
	cat $(foreach part,$(PARTS),$(TRUTH_DIR)/$(part).txt)

$(PARTS):
	mkdir -p $(TRUTH_DIR)
	$(TRUTH) --table --signals $(word 1,$(subst _, ,$@)) --bands $(word 2,$(subst _, ,$@)) \
	  > $(TRUTH_DIR)/$@.txt

# Candidates against the earlier fit, 11 delays of -25 to +25 ns with 2 draws each
WIDE := --sweep -25 25 --sweep-step 5 --fit-draws 2
VARIANT_wide := $(WIDE)
VARIANT_wide_dense := --sweep -25 25 --sweep-step 1 --fit-draws 4
VARIANT_spacing2 := $(WIDE) --half-spacing 3349
VARIANT_spacing3 := $(WIDE) --half-spacing 5023
VARIANT_batch7 := $(WIDE) --count 7 --window 10
VARIANT_taps33 := $(WIDE) --half-length 16
VARIANT_range :=
VARIANT_margin := --sweep -5 25
VARIANTS := $(foreach name,wide wide_dense spacing2 spacing3 batch7 taps33 range margin,$(name)_0 $(name)_1)

.PHONY: cal_truth_variants $(VARIANTS)

cal_truth_variants: $(VARIANTS)
	grep -H summary $(foreach part,$(VARIANTS),$(TRUTH_DIR)/variant_$(part).txt)

$(VARIANTS):
	mkdir -p $(TRUTH_DIR)
	$(TRUTH) --table --signals offset --widths 2 --bands $(lastword $(subst _, ,$@)) \
	  $(VARIANT_$(patsubst %_$(lastword $(subst _, ,$@)),%,$@)) > $(TRUTH_DIR)/variant_$@.txt

# 40 MS/s, two batches of 7 slots with windows of 10 epochs, band 0
BATCH40 := --rate 40e6 --count 7 --window 10
BATCH40_samples1 := --half-samples 1
BATCH40_samples2 :=
BATCH40_samples3 := --half-samples 3
BATCH40_samples1_margin := --half-samples 1 --sweep -5 25
BATCH40_samples1_step := --half-samples 1 --sweep-step 0.5
BATCH40_samples1_draws := --half-samples 1 --fit-draws 8
BATCH40_samples1_wide := --half-samples 1 $(WIDE)
BATCH40_PARTS := $(foreach name,samples1 samples2 samples3 samples1_margin samples1_step samples1_draws \
  samples1_wide,batch40_$(name))

.PHONY: cal_truth_batch40 $(BATCH40_PARTS)

cal_truth_batch40: $(BATCH40_PARTS)
	grep -H summary $(foreach part,$(BATCH40_PARTS),$(TRUTH_DIR)/$(part).txt)

$(BATCH40_PARTS):
	mkdir -p $(TRUTH_DIR)
	$(TRUTH) --table --signals offset --widths 2 --bands 0 $(BATCH40) \
	  $(BATCH40_$(patsubst batch40_%,%,$@)) > $(TRUTH_DIR)/$@.txt
