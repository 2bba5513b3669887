# Truth table of the Bias calibration chapter: make -j4 -f dv/scripts/cal_truth.mk cal_truth_table
# Each part runs one signal on one band over the ADC widths and seeds 1 to 3, and takes
# about 25 minutes; the table is the parts one after the other.

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build
TRUTH_DIR := $(BUILD_DIR)/cal_truth
PARTS := release_0 release_1 offset_0 offset_1

.PHONY: cal_truth_table $(PARTS)

cal_truth_table: $(PARTS)
	cat $(foreach part,$(PARTS),$(TRUTH_DIR)/$(part).txt)

$(PARTS):
	mkdir -p $(TRUTH_DIR)
	OPENBLAS_NUM_THREADS=1 python3 $(ROOT)/dv/scripts/cal_truth.py --table \
	  --signals $(word 1,$(subst _, ,$@)) --bands $(word 2,$(subst _, ,$@)) > $(TRUTH_DIR)/$@.txt
