# Shared testbench classes, for the source lists of the unit testbenches
UNIT_LIB_DIR := $(ROOT)/dv/unit/lib
UNIT_LIB := +incdir+$(UNIT_LIB_DIR) $(UNIT_LIB_DIR)/jsh_reg_if.sv $(UNIT_LIB_DIR)/jsh_axil_if.sv $(UNIT_LIB_DIR)/jsh_wsrc_if.sv \
	$(UNIT_LIB_DIR)/jsh_unit_tb_pkg.sv
