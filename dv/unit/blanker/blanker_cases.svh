// Cases of the blanker testbench, included in module tb

localparam real TONE_A = 0.1065;
// Mean power of noise of 3 (v units) per component at 4 bits, and of 1 at 2 bits
localparam real NOISE_MEAN_4BIT = 18.7;
localparam real NOISE_MEAN_2BIT = 3.9;

// Blanker on from a commit ahead of the index, with the mean staged for the first commit
task automatic blank_on(input int window_log2, input int pre, input int shift, input int ratio,
                        input int post, input int max_length);
  stage(1'b1, window_log2, pre, shift, ratio, post, max_length);
  commit_ahead(150);
  wait_commit();
endtask

// Waits until the pulse driver is well inside a pulse, with at least this many samples still to
// come, so that the detector has risen before a break
task automatic wait_in_pulse(input int left);
  int elapsed;
  elapsed = (pulse_length / 2 < 64) ? pulse_length / 2 : 64;
  while (pulse_left < left || pulse_left > pulse_length - elapsed) @(posedge adc_clk);
endtask

// Leading edges for every window length with P = 2^L - 1, then P = 31 and a long post-blank
task automatic case_edges();
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  set_agc_window(300);
  reader_enable = 1'b1;
  pulses(30.0, 40, 700, 300);
  for (int l = BLANK_L_MIN; l <= BLANK_L_MAX; l++) begin
    blank_on(l, (1 << l) - 1, 12, 40, 8, 4096);
    run_samples(6000);
    pause_and_check($sformatf("L = %0d, P = %0d", l, (1 << l) - 1));
  end
  blank_on(2, 31, 12, 40, 300, 4096);
  run_samples(6000);
  pause_and_check("P = 31, Q = 300");
  if (pulse_samples < 1000) fail($sformatf("only %0d pulse samples judged", pulse_samples));
  $display("leading edges: %0d pulses, %0d pulse samples judged, %0d without a would-be flag",
           pulse_count, pulse_samples, pulse_missed);
endtask

// Runs that merge and the maximum length: release, status and interrupt
task automatic case_merge();
  int releases_before;
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  reader_enable = 1'b1;

  // Pulses of 30 with gaps of 20, which P = 15 and Q = 8 close, one run per burst
  blank_on(4, 15, 12, 40, 8, 300);
  pulses(30.0, 30, 50);
  run_samples(1000);
  pause_and_check("released in a merged run");
  if (!blanker.released) fail("the merged run did not release");
  run_samples(500);
  pulses_off();
  run_samples(2000);
  pause_and_check("after the merged run");
  if (blanker.released) fail("the release outlived its run");
  if (blanker.releases != 1) fail($sformatf("%0d releases of one merged run", blanker.releases));

  // The same train with a maximum length above the burst: no release
  releases_before = blanker.releases;
  blank_on(4, 15, 12, 40, 8, 65535);
  pulses(30.0, 30, 50);
  run_samples(1500);
  pulses_off();
  run_samples(1000);
  pause_and_check("merged run below the maximum length");
  if (blanker.releases != releases_before) fail("a release below the maximum length");

  // Separate pulses close to the merge distance, and a second release
  pulses(30.0, 30, 30 + 15 + 8 + 2, 4);
  run_samples(3000);
  pulses_off();
  blank_on(3, 7, 12, 40, 60, 100);
  pulses(30.0, 40, 120);
  run_samples(2000);
  pulses_off();
  run_samples(1000);
  pause_and_check("second release");
  if (blanker.releases < 2) fail($sformatf("%0d releases in all", blanker.releases));
endtask

// A 6 dB step of the level and a tone switched on: release, recovery, later pulses blanked
task automatic case_level_step();
  longint flagged_before;
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  set_agc_window(1000);
  blank_on(4, 15, 12, 40, 32, 1024);
  pulses(30.0, 50, 1500, 400);
  run_samples(6000);
  pause_and_check("before the step");

  noise_sigma = 6.0;
  run_samples(12000);
  pause_and_check("after a 6 dB step");
  if (blanker.releases != 1) fail($sformatf("%0d releases after the step", blanker.releases));
  if (blanker.released) fail("still released after the step");
  flagged_before = blanker.flagged_count;
  run_samples(6000);
  pause_and_check("pulses after the step");
  if (blanker.flagged_count - flagged_before < 3 * 50)
    fail($sformatf(
         "only %0d samples flagged after the recovery", blanker.flagged_count - flagged_before));

  // Back down, then a tone 6 dB over the noise
  noise_sigma = 3.0;
  run_samples(8000);
  tone(6.0, TONE_A);
  run_samples(12000);
  pause_and_check("after the tone");
  if (blanker.releases != 2) fail($sformatf("%0d releases after the tone", blanker.releases));
  if (blanker.released) fail("still released after the tone");
  flagged_before = blanker.flagged_count;
  run_samples(6000);
  pause_and_check("pulses with the tone");
  if (blanker.flagged_count - flagged_before < 3 * 50)
    fail($sformatf("only %0d samples flagged with the tone", blanker.flagged_count - flagged_before
         ));
endtask

// Overruns and ADC resets inside runs
task automatic case_breaks();
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  reader_enable = 1'b1;
  blank_on(4, 15, 12, 40, 32, 200);
  pulses(30.0, 400, 1200, 200);
  for (int round = 0; round < 6; round++) begin
    wait_in_pulse(150);
    if (round % 2 == 0) overrun_burst(30 + $urandom_range(40));
    else adc_reset_in_traffic(1'b0);
    run_samples(1500);
  end
  pause_and_check("breaks");
  if (blanker.runs_cut < 4) fail($sformatf("only %0d runs cut by a break", blanker.runs_cut));
  if (stamped_breaks < 6) fail($sformatf("only %0d breaks seen", stamped_breaks));
endtask

// Core reset alone and an ADC reset, both in traffic, with an access in the first cycle after
task automatic case_resets();
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  blank_on(4, 15, 12, 40, 32, 4096);
  pulses(30.0, 60, 900, 300);
  run_samples(4000);
  wait_in_pulse(20);
  adc_reset_in_traffic(1'b1);
  run_samples(3000);
  pause_and_check("after the ADC reset");

  adc_enable = 1'b1;
  run_samples(1000);
  wait_in_pulse(20);
  core_reset_in_traffic(10);
  check_registers("after the core reset");
  start_adc(4, 3.0);
  run_samples(2000);
  if (taps_flagged == 0) fail("nothing flagged before the core reset");

  // The first commit loads the mean staged by then, a later one keeps the mean in force
  stage_mean(NOISE_MEAN_4BIT + 2.0);
  blank_on(4, 15, 12, 40, 32, 4096);
  run_samples(2000);
  stage_mean(40.0);
  blank_on(3, 7, 12, 40, 16, 4096);
  run_samples(3000);
  pause_and_check("after the commits");

  // A core reset of one cycle is low at exactly one clock edge
  adc_enable = 1'b1;
  run_samples(1000);
  wait_in_pulse(20);
  core_reset_in_traffic(1);
  check_registers("after the one-cycle core reset");
  start_adc(4, 3.0);
  run_samples(2000);
  pause_and_check("after the one-cycle core reset");
endtask

// Commits in traffic with random settings, refused ones, and commits that meet a break and the
// calibration interval
task automatic case_commits();
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  set_agc_window(500);
  reader_enable = 1'b1;
  pulses(30.0, 50, 800, 400);
  for (int round = 0; round < 8; round++) begin
    int l;
    l = $urandom_range(BLANK_L_MIN, BLANK_L_MAX);
    // Runs longer than the pulses never release and A of 10 or more keeps the mean from chasing
    // a pulse before its detector rises, so every pulse edge stays covered
    stage(($urandom_range(4) != 0), l, $urandom_range((1 << l) - 1, 31), $urandom_range(10, 16),
          $urandom_range(30, 80), $urandom_range(0, 200), $urandom_range(300, 4096));
    commit_ahead(100 + $urandom_range(300));
    if (round == 2) commit_ahead(500, CMD_BUSY);
    wait_commit();
    run_samples(1500);
    if (round % 3 == 2) pause_and_check($sformatf("commit round %0d", round));
  end

  // A late commit is refused and changes nothing
  stage(1'b1, 2, 3, 12, 40, 8, 4096);
  commit_at(longint'(sample_index) - 40, CMD_COMMIT_LATE);
  run_samples(1000);
  pause_and_check("late commit");

  // A commit on the first sample after an ADC reset
  adc_enable = 1'b0;
  repeat (400) @(posedge clk);
  stage(1'b1, 5, 31, 12, 40, 16, 4096);
  commit_at(longint'(sample_index), 0);
  adc_reset_in_traffic(1'b0);
  adc_enable = 1'b1;
  wait_commit();
  run_samples(2000);

  // A commit inside the calibration interval, which the blanker passes
  cal_begin(longint'(sample_index) + 200);
  stage(1'b1, 4, 15, 12, 40, 32, 4096);
  commit_ahead(400);
  wait_commit();
  run_samples(1500);
  cal_set_end(longint'(sample_index) + 300);
  cal_idle();
  run_samples(2000);
  pause_and_check("commits that meet");
  if (blanker.commits_with_break == 0) fail("no commit on a break");
  if (blanker.commits_in_bypass == 0) fail("no commit in the calibration interval");
endtask

// The 1-bit refusals in both orders, and their place after BUSY and COMMIT_LATE
task automatic case_one_bit();
  start_adc(2, 1.0);
  stage_mean(NOISE_MEAN_2BIT);
  pulses(20.0, 40, 600, 200);
  run_samples(500);

  // Enable staged first, then the width
  stage(1'b1, 4, 15, 12, 24, 16, 4096);
  set_width(1, CMD_CONFIG_REJECTED);
  reg_expect(REG_IN_CTRL[7:0], 32'h5, "IN_CTRL after a refused width");

  // Width first, then the enable with its commit
  stage(1'b0);
  set_width(1);
  stage(1'b1, 4, 15, 12, 24, 16, 4096);
  commit_at(longint'(sample_index) - 40, CMD_COMMIT_LATE);
  commit_ahead(200, CMD_CONFIG_REJECTED);
  run_samples(1000);
  pause_and_check("commit refused at 1 bit");

  // An enable pending, then in force
  stage(1'b0);
  set_width(2);
  stage(1'b1, 4, 15, 12, 24, 16, 4096);
  commit_ahead(3000);
  stage(1'b0);
  set_width(1, CMD_CONFIG_REJECTED);
  commit_ahead(3500, CMD_BUSY);
  wait_commit();
  set_width(1, CMD_CONFIG_REJECTED);
  run_samples(2000);
  pause_and_check("enable in force at 2 bits");
  stage(1'b0);
  commit_ahead(200);
  wait_commit();
  set_width(1);
  run_samples(1000);
  pause_and_check("off again at 1 bit");

  // BUSY ahead of CONFIG_REJECTED at 1 bit
  stage(1'b0, 3);
  commit_ahead(2000);
  stage(1'b1, 4, 15, 12, 24, 16, 4096);
  commit_ahead(2500, CMD_BUSY);
  wait_commit();
  commit_ahead(200, CMD_CONFIG_REJECTED);
  run_samples(1000);
endtask

// Reset values, fields and clamps of the blanker registers
logic [31:0] blank_ctrl_values[6] = '{
    32'h0,
    32'hFFFF_FFFF,
    32'h0011_0F71,
    32'h1203_0031,
    32'h8004_1F21,
    32'h0000_0060
};
logic [31:0] blank_short_values[4] = '{32'h0, 32'hFFFF_FFFF, 32'h0001_0400, 32'd777};
logic [7:0] blank_read_only[4] = '{8'hB0, 8'hB4, 8'hB8, 8'hBC};

task automatic case_regs();
  reg_rsp_t rsp;
  check_registers("reset");
  reg_expect(REG_BLANK_CTRL[7:0], 32'(BLANK_CTRL_RESET), "BLANK_CTRL reset");
  reg_expect(REG_BLANK_POST[7:0], 32'd32, "BLANK_POST reset");
  reg_expect(REG_BLANK_MAXLEN[7:0], 32'd4096, "BLANK_MAXLEN reset");
  reg_expect(REG_BLANK_MEAN[7:0], BLANK_MEAN_RESET, "BLANK_MEAN reset");
  reg_expect(REG_BLANK_COUNT[7:0], 32'h0, "BLANK_COUNT reset");
  reg_expect(REG_BLANK_PULSES[7:0], 32'h0, "BLANK_PULSES reset");
  reg_expect(REG_BLANK_STATUS[7:0], 32'h0, "BLANK_STATUS reset");
  foreach (blank_ctrl_values[k]) begin
    reg_write(REG_BLANK_CTRL[7:0], blank_ctrl_values[k]);
    void'(blanker.write(REG_BLANK_CTRL, blank_ctrl_values[k]));
    reg_expect(REG_BLANK_CTRL[7:0], blanker.staged_ctrl, $sformatf(
               "BLANK_CTRL from 0x%08x", blank_ctrl_values[k]));
  end
  foreach (blank_short_values[k]) begin
    reg_write(REG_BLANK_POST[7:0], blank_short_values[k]);
    void'(blanker.write(REG_BLANK_POST, blank_short_values[k]));
    reg_write(REG_BLANK_MAXLEN[7:0], blank_short_values[k]);
    void'(blanker.write(REG_BLANK_MAXLEN, blank_short_values[k]));
    check_registers($sformatf("BLANK_POST and BLANK_MAXLEN from 0x%08x", blank_short_values[k]));
  end
  reg_write(REG_BLANK_MEAN[7:0], 32'hDEAD_BEEF);
  void'(blanker.write(REG_BLANK_MEAN, 32'hDEAD_BEEF));

  // Read-only registers ignore writes without an error
  foreach (blank_read_only[k]) begin
    reg_access(1'b1, blank_read_only[k], 32'hFFFF_FFFF, rsp);
    if (rsp.error || rsp.refused)
      fail($sformatf("write to read-only 0x%02x answered an error", blank_read_only[k]));
  end
  check_registers("after the writes");
  stage(1'b0);
  start_adc(3, 2.0);
  run_samples(500);
endtask

// A notch section on a tone while a pulse train is blanked: bit-exact, and the suppression
// against the tone alone
task automatic case_notch_pulses();
  real alone;
  real blanked;
  reg_rsp_t rsp;
  longint off;
  start_adc(4, 3.0);
  tone(8.0, TONE_A);
  stage_mean(140.0);
  blank_on(4, 15, 10, 32, 32, 4096);
  stage_notch(0, notch_ctrl_of(NOTCH_ADAPTIVE, 5, 3), word_of(TONE_A + 0.015));
  stage_gain(320);
  commit_ahead(200);
  wait_commit();
  run_samples(20000);
  record_samples(16384);
  alone = line_db(TONE_A, 0) - line_db(TONE_A, 1) - 20.0 * $log10(256.0 / real'(notch.gain));
  pause_and_check("tone alone");

  pulses(30.0, 80, 2000, 400);
  run_samples(4000);
  record_samples(16384);
  blanked = line_db(TONE_A, 0) - line_db(TONE_A, 1) - 20.0 * $log10(256.0 / real'(notch.gain));
  pause_and_check("tone and pulses");
  reg_access(1'b0, REG_NOTCH_W0[7:0], '0, rsp);
  off = longint'($signed(rsp.rdata - word_of(TONE_A)));
  $display(
      "tone suppression at the tap, 4 bits, tone 8 dB, G 320: %.1f dB alone, %.1f dB with a pulse train blanked (%0d of %0d samples flagged)",
      alone, blanked, taps_flagged, taps);
  // 50 kHz at 20 MS/s, the notch chapter's measure of convergence
  if (off > 10737418 || off < -10737418)
    fail($sformatf("section 0 ended %.5f from its tone", real'(off) / 4294967296.0));
  if (taps_flagged == 0) fail("no pulse flagged");
endtask

// Calibration intervals that start and end inside pulses and inside a release: the interval's
// samples pass unflagged and change no state
task automatic case_bypass();
  start_adc(4, 3.0);
  stage_mean(NOISE_MEAN_4BIT);
  reader_enable = 1'b1;
  blank_on(4, 15, 12, 40, 32, 4096);
  pulses(30.0, 300, 700, 100);
  for (int round = 0; round < 4; round++) begin
    wait_in_pulse(100);
    cal_begin(longint'(sample_index) + 40 + $urandom_range(60));
    run_samples(150 + $urandom_range(300));
    cal_set_end(longint'(sample_index) + 20 + $urandom_range(200));
    cal_idle();
    run_samples(1500);
  end
  pause_and_check("intervals inside pulses");

  // An interval across a release
  blank_on(4, 15, 12, 40, 32, 100);
  wait_in_pulse(200);
  cal_begin(longint'(sample_index) + 120);
  run_samples(200);
  cal_set_end(longint'(sample_index) + 50);
  cal_idle();
  run_samples(2000);
  pause_and_check("interval across a release");
  if (blanker.bypassed_samples < 400)
    fail($sformatf("only %0d samples bypassed", blanker.bypassed_samples));
endtask

// Poisson mean that k or fewer events reach with a chance of 5%, by bisection
function automatic real poisson_upper(input longint k);
  real low;
  real high;
  low  = 0.0;
  high = 10.0 + 4.0 * real'(k);
  repeat (60) begin
    real middle;
    real term;
    real total;
    middle = (low + high) / 2.0;
    term   = $exp(-middle);
    total  = term;
    for (longint j = 1; j <= k; j++) begin
      term = term * middle / real'(j);
      total += term;
    end
    if (total > 0.05) low = middle;
    else high = middle;
  end
  return high;
endfunction

// Blanked fraction on noise alone at the reset settings with the enable set. The first commit
// loads the mean of the quantized noise, and the count starts after two time constants, so the
// figure holds no start-up transient.
task automatic case_noise();
  int bits;
  longint samples;
  real sigma;
  real mean_power;
  reg_rsp_t rsp;
  longint count_start;
  longint pulses_start;
  longint taps_start;
  longint flagged;
  longint events;
  longint counted;
  real fraction;
  real upper;
  real run_length;
  if (!$value$plusargs("WIDTH=%d", bits)) bits = 4;
  if (!$value$plusargs("SAMPLES=%d", samples)) samples = 4_000_000;
  // Noise per component (v units) and the mean power of its quantized samples
  case (bits)
    2: begin
      sigma = 1.0;
      mean_power = 2.728;
    end
    3: begin
      sigma = 2.0;
      mean_power = 8.663;
    end
    default: begin
      bits = 4;
      sigma = 3.0;
      mean_power = 18.667;
    end
  endcase
  watchdog_cycles = 8 * (samples + 400_000);
  adc_period = 15_000;
  start_adc(bits, sigma);
  stage_mean(mean_power);
  reg_write(REG_BLANK_CTRL[7:0], 32'(BLANK_CTRL_RESET) | 32'h1);
  void'(blanker.write(REG_BLANK_CTRL, 32'(BLANK_CTRL_RESET) | 32'h1));
  commit_ahead(150);
  wait_commit();
  run_samples(1 << (BLANK_A_MAX + 1));
  pause_and_check("settled");
  reg_access(1'b0, REG_BLANK_COUNT[7:0], '0, rsp);
  count_start = longint'(rsp.rdata);
  reg_access(1'b0, REG_BLANK_PULSES[7:0], '0, rsp);
  pulses_start = longint'(rsp.rdata);
  taps_start   = taps;

  adc_enable   = 1'b1;
  run_samples(samples);
  pause_and_check("noise");
  reg_access(1'b0, REG_BLANK_COUNT[7:0], '0, rsp);
  flagged = longint'(rsp.rdata) - count_start;
  reg_access(1'b0, REG_BLANK_PULSES[7:0], '0, rsp);
  events = longint'(rsp.rdata) - pulses_start;
  counted = taps - taps_start;

  // Flags come in runs of one detection each, so the bound is taken over detections. Without
  // one, a run is taken as P + 2^L + Q samples.
  fraction = real'(flagged) / real'(counted);
  run_length = (events > 0) ? real'(flagged) / real'(events) : real'(15 + 16 + 32);
  upper = poisson_upper(events) * run_length / real'(counted);
  $display(
      "blanked on noise, %0d bits, noise %.0f per component: %0d of %0d samples (%.2e), %0d detections, 95%% upper bound %.2e",
      bits, sigma, flagged, counted, fraction, events, upper);
  if (blanker.releases != 0) fail($sformatf("%0d releases on noise", blanker.releases));
  if (upper > 1.0e-4)
    fail($sformatf("blanked fraction %.2e, upper bound %.2e, target 1e-4", fraction, upper));
endtask

task automatic run_case(input string name);
  case (name)
    "edges": case_edges();
    "merge": case_merge();
    "level_step": begin
      watchdog_cycles = 4_000_000;
      case_level_step();
    end
    "breaks": case_breaks();
    "resets": case_resets();
    "commits": case_commits();
    "one_bit": case_one_bit();
    "regs": case_regs();
    "bypass": case_bypass();
    "noise": case_noise();
    "notch_pulses": begin
      watchdog_cycles = 4_000_000;
      case_notch_pulses();
    end
    default: begin
      $display("FAIL %s: no such case", name);
      $fatal(1);
    end
  endcase
endtask
