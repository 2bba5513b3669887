// Functional coverage of the CW notch, taken from the model's counts after a run

class jsh_notch_coverage;
  int section;
  int mode;
  int detect_change;
  int commit_result;
  int commit_meets;
  int stream;

  covergroup cg_mode;
    coverpoint section {bins sections[] = {[0 : NOTCH_SECTIONS - 1]};}
    coverpoint mode {
      bins off = {NOTCH_OFF};
      bins fixed = {NOTCH_FIXED};
      bins adaptive = {NOTCH_ADAPTIVE};
      bins automatic_mode = {NOTCH_AUTOMATIC};
    }
    section_mode: cross section, mode;
  endgroup

  covergroup cg_detect;
    coverpoint section {bins sections[] = {[0 : NOTCH_SECTIONS - 1]};}
    coverpoint detect_change {bins rise = {1}; bins fall = {2};}
    section_change: cross section, detect_change;
  endgroup

  // Results as the interface codes them: 0 accepted, 4 BUSY, 7 COMMIT_LATE
  covergroup cg_commit;
    coverpoint commit_result {bins accepted = {0}; bins busy = {4}; bins late = {7};}
    coverpoint commit_meets {bins plain = {0}; bins with_break = {1}; bins in_bypass = {2};}
  endgroup

  covergroup cg_stream;
    coverpoint stream {bins passed = {0}; bins notched = {1}; bins bypassed = {2};}
  endgroup

  function new();
    cg_mode = new();
    cg_detect = new();
    cg_commit = new();
    cg_stream = new();
  endfunction

  // Everything the cascade of one band went through; results are the commit answers seen
  function void sample_cascade(jsh_notch_cascade cascade, int results[$]);
    foreach (cascade.sections[s]) begin
      section = s;
      for (int m = 0; m < 4; m++) begin
        mode = m;
        if (cascade.sections[s].mode_samples[m] > 0) cg_mode.sample();
      end
      detect_change = 1;
      if (cascade.sections[s].rises > 0) cg_detect.sample();
      detect_change = 2;
      if (cascade.sections[s].falls > 0) cg_detect.sample();
    end
    foreach (results[k]) begin
      commit_result = results[k];
      commit_meets = 0;
      cg_commit.sample();
    end
    commit_result = 0;
    commit_meets = 1;
    if (cascade.commits_with_break > 0) cg_commit.sample();
    commit_meets = 2;
    if (cascade.commits_in_bypass > 0) cg_commit.sample();
    stream = 1;
    if (cascade.notched_samples > 0) cg_stream.sample();
    stream = 2;
    if (cascade.bypassed_samples > 0) cg_stream.sample();
    stream = 0;
    if (cascade.processed > cascade.notched_samples + cascade.bypassed_samples) cg_stream.sample();
  endfunction

  function void report(string where);
    $display("%s notch coverage: modes %.1f%%, detector changes %.1f%%, commits %.1f%%, stream %.1f%%",
             where, cg_mode.get_inst_coverage(), cg_detect.get_inst_coverage(),
             cg_commit.get_inst_coverage(), cg_stream.get_inst_coverage());
  endfunction
endclass
