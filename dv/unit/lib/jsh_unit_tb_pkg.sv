// Testbench classes shared by the unit testbenches
package jsh_unit_tb_pkg;
  import jsh_pkg::*;

  `include "jsh_reg_driver.svh"
  `include "jsh_axil_driver.svh"
  `include "jsh_wsrc_mem.svh"
endpackage
