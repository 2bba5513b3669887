// Functional coverage of the pulse blanker, taken from the model's counts after a run

class jsh_blanker_coverage;
  // What the samples of a run went through: 0 passed, 1 flagged, 2 released, 3 bypassed
  covergroup blank_state with function sample (int state);
    option.per_instance = 1;
    blank_sample_state: coverpoint state {
      bins passed = {0}; bins flagged = {1}; bins released = {2}; bins bypassed = {3};
    }
  endgroup

  // Answers to NOTCH_COMMIT and IN_CTRL writes as the interface codes them, one bin for each
  // answer a register can give. A cross would say the same, but the coverage script does not
  // count cross bins.
  covergroup blank_refusal with function sample (int register, int result);
    option.per_instance = 1;
    register_result: coverpoint register * 8 + result {
      bins commit_accepted = {0};
      bins commit_rejected = {1};
      bins commit_busy = {4};
      bins commit_late = {7};
      bins width_accepted = {8};
      bins width_rejected = {9};
    }
  endgroup

  // Requests that meet on one sample: 0 commit on a break, 1 commit in bypass, 2 release
  covergroup blank_meeting with function sample (int meeting);
    option.per_instance = 1;
    blank_meets: coverpoint meeting {
      bins commit_on_break = {0}; bins commit_in_bypass = {1}; bins run_released = {2};
    }
  endgroup

  function new();
    blank_state   = new();
    blank_refusal = new();
    blank_meeting = new();
  endfunction

  function void sample_blanker(jsh_blanker_model blanker);
    if (blanker.entered > blanker.flagged_index.size() + blanker.released_samples)
      blank_state.sample(0);
    if (blanker.flagged_index.size() > 0) blank_state.sample(1);
    if (blanker.released_samples > 0) blank_state.sample(2);
    if (blanker.bypassed_samples > 0) blank_state.sample(3);
    if (blanker.commits_with_break > 0) blank_meeting.sample(0);
    if (blanker.commits_in_bypass > 0) blank_meeting.sample(1);
    if (blanker.releases > 0) blank_meeting.sample(2);
  endfunction

  // Register 0 is NOTCH_COMMIT and 1 is IN_CTRL
  function void sample_result(int register, int result);
    blank_refusal.sample(register, result);
  endfunction

  function void report(string where);
    $display("%s blanker coverage: states %.1f%%, refusals %.1f%%, meetings %.1f%%", where,
             blank_state.get_inst_coverage(), blank_refusal.get_inst_coverage(),
             blank_meeting.get_inst_coverage());
  endfunction
endclass
