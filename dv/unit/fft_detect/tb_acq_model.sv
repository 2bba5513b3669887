// Reference model against the NumPy correlator on exported trials, every record word
module tb_acq_model;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  `include "acq_trials.svh"

  initial begin
    string folder;
    int trials;
    int blocks;
    jsh_acq_trial trial;
    jsh_acq_corr corr;
    jsh_acq_entry list[$];
    bit [63:0] words[8];

    if (!$value$plusargs("TRIALS_DIR=%s", folder)) folder = "build/acq/trials";
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 4;
    if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 10;
    corr = new();
    corr.nc_blocks = blocks;
    if (!$value$plusargs("ALPHA=%d", corr.alpha)) corr.alpha = 966;

    for (int t = 0; t < trials; t++) begin
      trial = new();
      if (!trial.load(folder, t, blocks)) break;
      corr.search(trial.blocks, blocks, list);
      jsh_acq_corr::record(list, 0, words);
      for (int w = 0; w < 8; w++)
        jsh_check::expect_equal(words[w], trial.expected[w], $sformatf("trial %0d word %0d", t, w));
      $display("trial %0d: %0d entries, first cell %0d doppler %0d power %0d", t, list.size(),
               list.size() ? list[0].code_cell : -1, list.size() ? list[0].doppler : 0,
               list.size() ? list[0].power : 0);
    end
    $display("FFT wraps: forward %0d, inverse %0d", corr.forward.wraps, corr.inverse.wraps);
    if (corr.forward.wraps + corr.inverse.wraps != 0) jsh_check::fail("a transform wrapped");
    if (jsh_check::errors == 0) $display("PASS acq_model %0d trials", trials);
    else $display("FAIL acq_model: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
