// Functional coverage of the CW notch, taken from the model's counts after a run

class jsh_notch_coverage;
  // Modes: 0 off, 1 fixed, 2 adaptive, 3 automatic
  covergroup notch_mode with function sample(int section, int mode);
    option.per_instance = 1;
    notch_section: coverpoint section {bins sections[] = {[0 : 1]};}
    notch_mode_used: coverpoint mode {
      bins off = {0};
      bins fixed = {1};
      bins adaptive = {2};
      bins automatic_mode = {3};
    }
    section_mode: cross notch_section, notch_mode_used;
  endgroup

  covergroup notch_detect with function sample(int section, int change);
    option.per_instance = 1;
    notch_section: coverpoint section {bins sections[] = {[0 : 1]};}
    detect_change: coverpoint change {bins rise = {1}; bins fall = {2};}
    section_change: cross notch_section, detect_change;
  endgroup

  // Results as the interface codes them: 0 accepted, 4 BUSY, 7 COMMIT_LATE
  covergroup notch_commit with function sample(int result, int meets);
    option.per_instance = 1;
    commit_result: coverpoint result {bins accepted = {0}; bins busy = {4}; bins late = {7};}
    commit_meets: coverpoint meets {bins plain = {0}; bins with_break = {1}; bins in_bypass = {2};}
  endgroup

  covergroup notch_stream with function sample(int kind);
    option.per_instance = 1;
    stream_kind: coverpoint kind {bins passed = {0}; bins notched = {1}; bins bypassed = {2};}
  endgroup

  function new();
    notch_mode = new();
    notch_detect = new();
    notch_commit = new();
    notch_stream = new();
  endfunction

  // Everything the cascade of one band went through; results are the commit answers seen
  function void sample_cascade(jsh_notch_cascade cascade, int results[$]);
    sample_sections(cascade);
    sample_commits(results);
  endfunction

  function void sample_sections(jsh_notch_cascade cascade);
    foreach (cascade.sections[s]) begin
      for (int m = 0; m < 4; m++) begin
        if (cascade.sections[s].mode_samples[m] > 0) notch_mode.sample(s, m);
      end
      if (cascade.sections[s].rises > 0) notch_detect.sample(s, 1);
      if (cascade.sections[s].falls > 0) notch_detect.sample(s, 2);
    end
    if (cascade.commits_with_break > 0) notch_commit.sample(0, 1);
    if (cascade.commits_in_bypass > 0) notch_commit.sample(0, 2);
    if (cascade.notched_samples > 0) notch_stream.sample(1);
    if (cascade.bypassed_samples > 0) notch_stream.sample(2);
    if (cascade.processed > cascade.notched_samples + cascade.bypassed_samples) begin
      notch_stream.sample(0);
    end
  endfunction

  function void sample_commits(int results[$]);
    foreach (results[k]) notch_commit.sample(results[k], 0);
  endfunction

  function void report(string where);
    $display("%s notch coverage: modes %.1f%%, detector changes %.1f%%, commits %.1f%%, stream %.1f%%",
             where, notch_mode.get_inst_coverage(), notch_detect.get_inst_coverage(),
             notch_commit.get_inst_coverage(), notch_stream.get_inst_coverage());
  endfunction
endclass
