# Measurement unit testbench, large and small build
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

SEED ?= 1
SOURCES := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/common/jsh_reset_seen.sv $(ROOT)/rtl/common/jsh_sync_fifo.sv $(ROOT)/rtl/common/jsh_ram_1r1w.sv \
	$(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f)) \
	$(ROOT)/rtl/jsh_tic_gen.sv $(ROOT)/rtl/jsh_rec_writer.sv $(ROOT)/rtl/jsh_rec_former.sv \
	$(ROOT)/rtl/jsh_meas.sv $(UNIT_LIB) tb_meas.sv

.PHONY: meas meas_small meas_reset_one meas_reset_one_small

meas:
	$(call sim_run,$(SOURCES),tb_meas,$(SEED))

meas_small:
	$(call sim_run,-DJSH_SMALL $(SOURCES),tb_meas,$(SEED))

meas_reset_one:
	$(call sim_run,$(SOURCES) +TEST=reset_one,tb_meas,$(SEED))

meas_reset_one_small:
	$(call sim_run,-DJSH_SMALL $(SOURCES) +TEST=reset_one,tb_meas,$(SEED))
