// Cases of the notch testbench, included in module tb

// Tone frequencies in cycles per sample (at 20 MS/s, 0.1065 is 2.13 MHz)
localparam real TONE_A = 0.1065;
localparam real TONE_B = -0.2731;

// Second and fourth quadrants of w, and one tone within half a table step (1/1024) of each
// quadrant boundary, on the side of the second or fourth quadrant
localparam real TONE_C = 0.3712;
localparam real TONE_D = -0.1187;
localparam real EDGE_QUARTER = 0.2504;
localparam real EDGE_HALF = 0.4996;
localparam real EDGE_THREE_QUARTERS = -0.2496;
localparam real EDGE_ZERO = -0.0004;

// A section on each of two tones (15 and 10 dB), both lines judged at the tap
task automatic tone_pair(input int mode, input real tones[2], input real offsets[2],
                         input string where);
  start_adc(4, 3.0);
  tone(0, 15.0, tones[0]);
  tone(1, 10.0, tones[1]);
  for (int s = 0; s < NOTCH_SECTIONS; s++)
    stage(s, ctrl_of(mode, 5, 3, 8, 128), word_of(tones[s] + offsets[s]));
  stage_gain(320);
  commit_ahead(200);
  wait_commit();
  run_samples((mode == NOTCH_FIXED) ? 2000 : 8000);
  record_samples(4096);
  pause_and_check(where);

  // 20 dB is well below the 26 dB that the adaptive sections leave after this short settling and
  // far above a zero placed in the wrong quadrant, which leaves the tone within a few dB
  for (int s = 0; s < NOTCH_SECTIONS; s++) begin
    reg_rsp_t rsp;
    real drop;
    longint off;
    drop = tap_suppression(tones[s]);
    reg_access(1'b0, section_reg(REG_NOTCH_W0, s), '0, rsp);
    off = signed_distance(rsp.rdata, word_of(tones[s]));
    $display("%s: tone at %.4f, section %0d at %.5f, %.1f dB down at the tap", where, tones[s], s,
             real'(off) / 4294967296.0 + tones[s], drop);
    if (drop < 20.0)
      fail($sformatf("%s: tone at %.4f only %.1f dB down at the tap", where, tones[s], drop));
    // 50 kHz at 20 MS/s
    if (off > 10737418 || off < -10737418)
      fail($sformatf("%s: section %0d ended %.5f from its tone", where, s, real'(off) / 4294967296.0));
  end
  if (mode == NOTCH_AUTOMATIC) begin
    reg_rsp_t rsp;
    reg_access(1'b0, REG_NOTCH_STATUS[7:0], '0, rsp);
    if (rsp.rdata[5:4] != 2'b11)
      fail($sformatf("%s: detectors %02b, both should be set", where, rsp.rdata[5:4]));
  end
endtask

// Second and fourth quadrants, then the four boundaries. An adapting section starts 0.01 away
// from its tone, which puts the edge starts across the boundary.
task automatic quadrant_pairs(input int mode, input real start_offset, input string label);
  tone_pair(mode, '{TONE_C, TONE_D}, '{start_offset, -start_offset},
            {label, ", second and fourth quadrants"});
  tone_pair(mode, '{EDGE_QUARTER, EDGE_ZERO}, '{-start_offset, start_offset},
            {label, ", at a quarter and at zero"});
  tone_pair(mode, '{EDGE_HALF, EDGE_THREE_QUARTERS}, '{start_offset, -start_offset},
            {label, ", at a half and at three quarters"});
endtask

task automatic case_passthrough();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  run_samples(3000);
  if (taps_notched != 0) fail("samples notched with both sections off");
  pause_and_check("off");

  // Both sections in use, but the whole stretch in a calibration interval
  cal_begin(longint'(sample_index) + 200);
  stage(0, ctrl_of(NOTCH_ADAPTIVE), word_of(TONE_A + 0.01));
  stage(1, ctrl_of(NOTCH_FIXED), word_of(TONE_B));
  stage_gain(300);
  commit_ahead(100);
  run_samples(3000);
  pause_and_check("bypass");
  if (taps_bypassed < 2700) fail($sformatf("only %0d samples bypassed", taps_bypassed));

  // Back to off at 2 bits
  stage(0, ctrl_of(NOTCH_OFF), 0);
  stage(1, ctrl_of(NOTCH_OFF), 0);
  commit_ahead(100);
  wait_commit();
  start_adc(2, 1.0);
  cal_set_end(longint'(sample_index) + 50);
  cal_idle();
  run_samples(3000);
  pause_and_check("off at 2 bits");
endtask

task automatic case_fixed();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  tone(1, 10.0, TONE_B);
  stage(0, ctrl_of(NOTCH_FIXED, 5), word_of(TONE_A));
  stage(1, ctrl_of(NOTCH_FIXED, 4), word_of(TONE_B));
  commit_ahead(200);
  run_samples(6000);
  pause_and_check("fixed");
  stage_gain(700);
  stage(1, ctrl_of(NOTCH_FIXED, 7), word_of(TONE_B + 0.003));
  commit_ahead(300);
  run_samples(6000);
  pause_and_check("fixed, new gain");
  if (taps_notched < 11000) fail($sformatf("only %0d samples notched", taps_notched));
  quadrant_pairs(NOTCH_FIXED, 0.0, "fixed");
endtask

task automatic case_adapt();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  tone(1, 12.0, TONE_B);
  stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, 3), word_of(TONE_A + 0.015));
  stage(1, ctrl_of(NOTCH_ADAPTIVE, 5, 3), word_of(TONE_B - 0.02));
  commit_ahead(200);
  run_samples(8000);
  pause_and_check("adaptive 4 bits");
  start_adc(2, 1.0);
  stage(0, ctrl_of(NOTCH_ADAPTIVE, 4, 0), word_of(TONE_A - 0.01));
  stage(1, ctrl_of(NOTCH_ADAPTIVE, 6, 1, 8, 200, 1), 0);
  stage_gain(512);
  commit_ahead(200);
  run_samples(8000);
  pause_and_check("adaptive 2 bits");
  quadrant_pairs(NOTCH_ADAPTIVE, 0.01, "adaptive");
endtask

task automatic case_automatic();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  stage(0, ctrl_of(NOTCH_AUTOMATIC, 5, 3, 8, 128), word_of(TONE_A + 0.01));
  stage(1, ctrl_of(NOTCH_AUTOMATIC, 5, 3, 8, 128), word_of(TONE_B));
  commit_ahead(200);
  run_samples(4000);
  pause_and_check("automatic, tone on");
  if (model.sections[0].detect != 1) fail("section 0 did not detect the tone");
  if (model.sections[1].detect != 0) fail("section 1 detected a tone that is not there");

  // Tone off: the detector clears and the output is the input again
  tone(0, -200.0, TONE_A);
  run_samples(2000);
  pause_and_check("automatic, tone off");
  if (model.sections[0].detect != 0) fail("section 0 still detects");

  // Tone back: a second rise
  tone(0, 12.0, TONE_A);
  run_samples(4000);
  pause_and_check("automatic, tone back");
  if (model.rises < 2) fail($sformatf("%0d detector rises", model.rises));

  // Detection off with no tone at all at 2 bits
  tone(0, -200.0, TONE_A);
  start_adc(2, 1.0);
  stage(0, ctrl_of(NOTCH_AUTOMATIC, 5, 0, 8, 128), word_of(0.2));
  stage(1, ctrl_of(NOTCH_OFF), 0);
  commit_ahead(200);
  wait_commit();
  begin
    longint notched_before;
    notched_before = taps_notched;
    run_samples(4000);
    if (taps_notched != notched_before) fail("automatic section applied without a tone");
  end
  pause_and_check("automatic, no tone");
  quadrant_pairs(NOTCH_AUTOMATIC, 0.01, "automatic");
endtask

// Both sections' detectors rise on one sample, twice, and the band's interrupt pulses once for each
task automatic case_double_rise();
  start_adc(4, 3.0);
  for (int round = 0; round < 2; round++) begin
    longint doubles_before;
    doubles_before = double_rise_samples;
    // Section 0 keeps the other tone, so its output is about half its input
    tone(0, 15.0, TONE_A);
    tone(1, 15.0, TONE_C);
    stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 10, 192), word_of(TONE_A));
    stage(1, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 10, 192), word_of(TONE_C));
    commit_ahead(200);
    wait_commit();
    run_samples(4096);
    pause_and_check($sformatf("double rise %0d", round));
    if (!model.sections[0].detect || !model.sections[1].detect)
      fail($sformatf("round %0d: detectors %0b%0b, both should be set", round,
                     model.sections[1].detect, model.sections[0].detect));
    if (double_rise_samples == doubles_before)
      fail($sformatf("round %0d: no sample on which both detectors rose", round));
  end
endtask

// Convergence from start frequencies across the band, measured on the stream
task automatic case_convergence();
  real starts[6] = '{-0.125, 0.125, -0.05, 0.03, 0.3, -0.45};
  int ks[6] = '{5, 5, 5, 5, 4, 4};
  start_adc(4, 3.0);
  tone(0, 12.0, TONE_A);
  adc_period = 15_000;
  foreach (starts[j]) begin
    longint settled;
    stage(0, ctrl_of(NOTCH_ADAPTIVE, ks[j], 3), word_of(TONE_A + starts[j]));
    stage(1, ctrl_of(NOTCH_OFF), 0);
    commit_ahead(200);
    wait_commit();
    clear_stream();
    record_stream = 1'b1;
    run_samples((ks[j] == 4) ? 60000 : 20000);
    record_stream = 1'b0;
    settled = settle_samples(word_of(TONE_A));
    $display("convergence from %.3f of the rate, K=%0d: %0d samples (%.3f ms at 20 MS/s)",
             starts[j], ks[j], settled, real'(settled) / 20.0e3);
    if (settled < 0) fail($sformatf("no convergence from %.3f", starts[j]));
    // Within 2.5 MHz of a 20 MS/s band the chapter asks 2 ms, from anywhere 20 ms with K = 4
    if (ks[j] == 5 && settled > 40000)
      fail($sformatf("%0d samples to converge from %.3f, more than 2 ms", settled, starts[j]));
    if (ks[j] == 4 && settled > 400000)
      fail($sformatf("%0d samples to converge from %.3f, more than 20 ms", settled, starts[j]));
    pause_and_check($sformatf("start %0d", j));
  end
endtask

task automatic case_saturation();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  stage(0, ctrl_of(NOTCH_FIXED, 5), word_of(TONE_A));
  stage(1, ctrl_of(NOTCH_OFF), 0);
  stage_gain(4095);
  commit_ahead(200);
  run_samples(5000);
  pause_and_check("gain 4095");
  if (model.saturated < 1000) fail($sformatf("only %0d saturated samples", model.saturated));
  stage_gain(64);
  commit_ahead(200);
  run_samples(3000);
  pause_and_check("gain 64");
endtask

task automatic case_commit();
  longint unsigned at;
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  tone(1, 10.0, TONE_B);

  // Mid-stream changes, each at a named sample
  stage(0, ctrl_of(NOTCH_ADAPTIVE), word_of(TONE_A + 0.01));
  commit_ahead(150);
  run_samples(2000);
  stage(0, ctrl_of(NOTCH_AUTOMATIC, 4, 2, 9, 160, 1), word_of(0.4));
  stage(1, ctrl_of(NOTCH_FIXED, 3), word_of(TONE_B));
  stage_gain(200);
  commit_ahead(400);
  run_samples(2000);
  pause_and_check("after two commits");

  // A late commit is refused and changes nothing
  stage(1, ctrl_of(NOTCH_OFF), 0);
  commit_at(longint'(sample_index) - 100, 1);
  run_samples(1000);
  pause_and_check("late commit");

  // BUSY while pending, staging writes while pending go to the next commit
  at = longint'(sample_index) + 3000;
  commit_at(at, 0);
  stage(0, ctrl_of(NOTCH_FIXED, 6), word_of(TONE_A));
  commit_at(at + 10, 2);
  reg_expect(REG_NOTCH_STATUS[7:0], model.status(), "NOTCH_STATUS while pending");
  run_samples(4000);
  pause_and_check("after the pending commit");
  commit_ahead(100);
  run_samples(1000);
  pause_and_check("the staged settings");

  // K and L below their minimum read back as the minimum
  stage(0, ctrl_of(NOTCH_FIXED, 0, 3, 3), word_of(TONE_A));
  commit_ahead(100);
  run_samples(1000);
  pause_and_check("K and L at their minimum");
endtask

task automatic case_bypass();
  longint unsigned s0;
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  stage(0, ctrl_of(NOTCH_AUTOMATIC, 5, 3, 8), word_of(TONE_A + 0.005));
  stage(1, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 8), word_of(TONE_B));
  commit_ahead(100);
  run_samples(3000);
  pause_and_check("before calibration");

  // A run whose end becomes known late
  s0 = longint'(sample_index) + 500;
  cal_begin(s0);
  run_samples(2000);
  pause_and_check("in the interval, end unknown");
  cal_set_end(longint'(sample_index) + 700);
  run_samples(400);
  cal_idle();
  run_samples(2000);
  pause_and_check("after the interval");
  if (taps_bypassed < 2000) fail($sformatf("only %0d samples bypassed", taps_bypassed));

  // A commit inside the interval takes effect and the sample is still bypassed
  cal_begin(longint'(sample_index) + 200);
  stage(1, ctrl_of(NOTCH_FIXED, 4), word_of(TONE_B));
  commit_ahead(400);
  run_samples(1500);
  pause_and_check("commit in the interval");

  // The run ends by an ADC reset: the sequencer sets the end from the index
  adc_reset_pulse();
  cal_set_end(longint'(sample_index) + 40);
  cal_idle();
  adc_enable = 1'b1;
  run_samples(3000);
  pause_and_check("after an ADC reset in the interval");
endtask

task automatic case_break();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  tone(1, 10.0, TONE_B);
  stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 8), word_of(TONE_A + 0.01));
  stage(1, ctrl_of(NOTCH_AUTOMATIC, 5, 3, 8), word_of(TONE_B - 0.01));
  commit_ahead(100);
  run_samples(4000);
  pause_and_check("before the breaks");
  overrun_burst(60);
  run_samples(2000);
  pause_and_check("after an overrun");
  overrun_burst(200);
  run_samples(2000);
  adc_reset_pulse();
  adc_enable = 1'b1;
  run_samples(3000);
  pause_and_check("after an ADC reset");
  if (taps_break < 2) fail($sformatf("only %0d samples after a break", taps_break));
endtask

task automatic case_core_reset();
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 8), word_of(TONE_A + 0.01));
  stage(1, ctrl_of(NOTCH_FIXED, 5), word_of(TONE_B));
  stage_gain(400);
  commit_ahead(100);
  run_samples(3000);
  pause_and_check("before the reset");
  core_reset_pulse(1'b1);
  check_registers("after the reset");
  start_adc(4, 3.0);
  run_samples(3000);
  pause_and_check("running after the reset");
endtask

// A one-cycle core reset with both sections working and a commit pending, then the cascade off
// until a new commit, and adapting again
task automatic case_core_reset_one();
  longint notched_before;
  start_adc(4, 3.0);
  tone(0, 15.0, TONE_A);
  tone(1, 10.0, TONE_B);
  stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 8), word_of(TONE_A + 0.01));
  stage(1, ctrl_of(NOTCH_AUTOMATIC, 5, 3, 8), word_of(TONE_B - 0.01));
  stage_gain(400);
  commit_ahead(100);
  run_samples(3000);
  pause_and_check("before the reset");
  stage(0, ctrl_of(NOTCH_FIXED, 6), word_of(TONE_A));
  stage_gain(300);
  commit_ahead(5000);
  run_samples(500);
  core_reset_one_edge();
  check_registers("after the one-cycle reset");

  start_adc(4, 3.0);
  notched_before = taps_notched;
  run_samples(2000);
  if (resync_index != 0)
    fail($sformatf("first tap after the one-cycle reset has index %0d", resync_index));
  if (taps_notched != notched_before) fail("samples notched after the reset with both sections off");
  pause_and_check("off after the one-cycle reset");

  stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, 3, 8), word_of(TONE_A - 0.01));
  stage(1, ctrl_of(NOTCH_FIXED, 5), word_of(TONE_B));
  stage_gain(320);
  commit_ahead(200);
  run_samples(4000);
  pause_and_check("adapting after the one-cycle reset");
  if (taps_notched == notched_before) fail("nothing notched after the commit that followed the reset");
endtask

// The figures of the CW notch chapter, measured on the RTL stream
task automatic case_figures();
  real levels[2] = '{10.0, 20.0};
  int widths[2] = '{4, 2};
  adc_period = 15_000;
  foreach (widths[b]) begin
    foreach (levels[j]) begin
      real line_in;
      real line_out;
      longint settled;
      start_adc(widths[b], (widths[b] == 4) ? 3.0 : 1.0);
      tone(0, levels[j], TONE_A);
      tone(1, -200.0, TONE_B);
      stage(0, ctrl_of(NOTCH_ADAPTIVE, 5, (widths[b] == 4) ? 3 : 0), word_of(TONE_A + 0.015));
      stage(1, ctrl_of(NOTCH_OFF), 0);
      stage_gain((widths[b] == 4) ? 320 : 640);
      commit_ahead(200);
      wait_commit();
      clear_stream();
      record_stream = 1'b1;
      run_samples(40000);
      record_stream = 1'b0;
      line_in = line_db(TONE_A, 0, 20000);
      line_out = line_db(TONE_A, 1, 20000) + 20.0 * $log10(256.0 / real'(model.gain));
      // The chapter's suppression is taken at the section output, which the tap shows only
      // after the requantization, so this figure is reported and not judged
      $display("suppression at the tap, %0d bits, tone %.0f dB, G %0d: %.1f dB", widths[b], levels[j],
               model.gain, line_in - line_out);
      settled = settle_samples(word_of(TONE_A));
      $display("convergence, %0d bits, tone %.0f dB, start 300 kHz off: %.3f ms at 20 MS/s",
               widths[b], levels[j], real'(settled) / 20.0e3);
      if (settled < 0 || settled > 40000) fail("no convergence within 2 ms from 300 kHz");
      pause_and_check("figures");
    end
  end
endtask

task automatic run_case(input string name);
  case (name)
    "passthrough": case_passthrough();
    "fixed": case_fixed();
    "adapt": case_adapt();
    "automatic": case_automatic();
    "double_rise": case_double_rise();
    "convergence": begin
      watchdog_cycles = 8_000_000;
      case_convergence();
    end
    "saturation": case_saturation();
    "commit": case_commit();
    "bypass": case_bypass();
    "break": case_break();
    "core_reset": case_core_reset();
    "core_reset_one": case_core_reset_one();
    "figures": begin
      watchdog_cycles = 8_000_000;
      case_figures();
    end
    default: begin
      $display("FAIL %s: no such case", name);
      $fatal(1);
    end
  endcase
endtask
