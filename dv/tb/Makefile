# Top-level tests: make -C dv/tb run TEST=name BUILD=small|large SEED=n [PLUSARGS=...]

ROOT := $(abspath ../..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/tb

include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/verilator.mk

SIM_FLAGS += --timescale 1ns/1ps

BUILD ?= small
TEST ?= one_channel
SEED ?= 1
PLUSARGS ?=

DEFINES_small := +define+JSH_SMALL
DEFINES_large :=
SRC = $(DEFINES_$(BUILD)) -f rtl/jsh_$(BUILD).f -f rtl/sim_macros.f -f dv/tb/tb.f
MODEL_SRC := rtl/jsh_pkg.sv -f dv/model/model.f dv/model/jsh_model_selftest.sv

.PHONY: run model_selftest verilate verilate_run

run:
	mkdir -p $(BUILD_DIR)
	cd $(ROOT) && $(call sim_run,$(SRC) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS),tb,$(SEED))

model_selftest:
	cd $(ROOT) && $(call sim_run,$(MODEL_SRC),jsh_model_selftest,$(SEED))

# Second simulator for coverage; the binary takes the same plus arguments
verilate:
	mkdir -p $(WORK)/$(BUILD)
	cd $(ROOT) && $(VERILATOR_TB) \
	  --timescale 1ns/1ps $(VERILATOR_FLAGS) $(SRC) --top-module tb \
	  --Mdir $(WORK)/$(BUILD) -o tb_$(BUILD)

# One test in the second simulator
verilate_run: verilate
	cd $(ROOT) && $(WORK)/$(BUILD)/tb_$(BUILD) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)
