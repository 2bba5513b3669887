// Class library of the top-level testbench
package jsh_tb_pkg;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  `include "jsh_scenario.svh"
  `include "jsh_tb_cfg.svh"
  `include "jsh_frontend.svh"
  `include "jsh_adc_agent.svh"
  `include "jsh_cal_frontend.svh"
  `include "jsh_coverage.svh"
  `include "jsh_notch_coverage.svh"
  `include "jsh_axil_master.svh"
  `include "jsh_axi_mem.svh"
  `include "jsh_ring_reader.svh"
  `include "jsh_loop_bus.svh"
  `include "jsh_scoreboard.svh"
  `include "jsh_env.svh"
  `include "jsh_acq_agent.svh"
  `include "tests/jsh_test.svh"
  `include "tests/jsh_tracking_tests.svh"
  `include "tests/jsh_error_tests.svh"
  `include "tests/jsh_cal_base.svh"
  `include "tests/jsh_cal_tests.svh"
  `include "tests/jsh_bus_tests.svh"
  `include "tests/jsh_time_base_tests.svh"
  `include "tests/jsh_meander_tests.svh"
  `include "tests/jsh_acq_tests.svh"
  `include "tests/jsh_random_tests.svh"
  `include "tests/jsh_notch_tests.svh"
  `include "tests/jsh_cover_tests.svh"
  `include "tests/jsh_test_list.svh"
endpackage
