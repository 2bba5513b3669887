# Host interface unit testbenches: register slave and AXI master
ROOT := $(abspath ../../..)
include $(ROOT)/tools/tools.mk
include $(ROOT)/dv/unit/lib/lib.mk

SEED ?= 1
LIBRARY := $(ROOT)/rtl/jsh_pkg.sv $(ROOT)/rtl/common/jsh_reset_seen.sv $(ROOT)/rtl/common/jsh_sync_fifo.sv $(ROOT)/rtl/common/jsh_ram_1r1w.sv \
	$(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/sim_macros.f))

.PHONY: host_regs host_regs_small host_regs_reset_one axi_master axi_master_reset_one

host_regs:
	$(call sim_run,$(LIBRARY) $(ROOT)/rtl/jsh_host_regs.sv $(UNIT_LIB) tb_host_regs.sv,tb_host_regs,$(SEED))

host_regs_small:
	$(call sim_run,-DJSH_SMALL $(LIBRARY) $(ROOT)/rtl/jsh_host_regs.sv $(UNIT_LIB) tb_host_regs.sv,tb_host_regs,$(SEED))

axi_master:
	$(call sim_run,$(LIBRARY) $(ROOT)/rtl/jsh_axi_master.sv tb_axi_master.sv,tb_axi_master,$(SEED))

host_regs_reset_one:
	$(call sim_run,$(LIBRARY) $(ROOT)/rtl/jsh_host_regs.sv $(UNIT_LIB) tb_host_regs.sv +TEST=reset_one,tb_host_regs,$(SEED))

axi_master_reset_one:
	$(call sim_run,$(LIBRARY) $(ROOT)/rtl/jsh_axi_master.sv tb_axi_master.sv +TEST=reset_one,tb_axi_master,$(SEED))
