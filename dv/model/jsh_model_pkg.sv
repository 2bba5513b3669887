// Transaction-level reference model of the tracking path and records
package jsh_model_pkg;
  import jsh_pkg::*;

  `include "jsh_check.svh"
  `include "jsh_model_math.svh"
  `include "jsh_record.svh"
  `include "jsh_loop_model.svh"
  `include "jsh_cal_math.svh"
  `include "jsh_notch_model.svh"
  `include "jsh_blanker_model.svh"
  `include "jsh_band_model.svh"
  `include "jsh_cal_run.svh"
  `include "jsh_mtm_model.svh"
  `include "jsh_mtm_window.svh"
  `include "jsh_channel_model.svh"
  `include "jsh_ref_model.svh"
  `include "jsh_acq_fft.svh"
  `include "jsh_acq_corr.svh"
  `include "jsh_acq_front.svh"
  `include "jsh_acq_model.svh"

endpackage
