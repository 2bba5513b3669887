// CW notch at the top level: jammed bands tracked through the cascade, every record against the model

// Host side of one band's cascade: staging, commits and the registers against the model
class jsh_notch_host;
  jsh_error_test test;
  jsh_env env;
  int band;

  function new(jsh_error_test test, int band);
    this.test = test;
    this.env = test.env;
    this.band = band;
  endfunction

  static function bit [31:0] ctrl_word(int mode, int k = 5, int m = 3, int l = 12, int t = 128,
                                       bit keep = 0);
    return 32'(mode | (k << 4) | (m << 8) | (int'(keep) << 16) | (l << 20) | (t << 24));
  endfunction

  function bit [15:0] section_reg(bit [15:0] reg0, int s);
    return env.input_reg(band, reg0 + 16'(s) * NOTCH_SECTION_STRIDE);
  endfunction

  // Frequency word of an IF of the band
  function bit [31:0] freq_word(real hz);
    return jsh_frontend::word(jsh_frontend::wrap_unit(hz / env.cfg.bands[band].rate_hz));
  endfunction

  // IF of a slot of the band (slot numbers -7 to 6), as the ADC driver places its satellites
  function real slot_hz(int slot);
    return jsh_frontend::slot_if(band, slot) + env.cfg.bands[band].if_offset_hz;
  endfunction

  task stage(int s, bit [31:0] ctrl, bit [31:0] freq);
    env.bus.write_ok(section_reg(REG_NOTCH_CTRL0, s), ctrl);
    env.bus.write_ok(section_reg(REG_NOTCH_FREQ0, s), freq);
  endtask

  task stage_gain(int gain);
    env.bus.write_ok(env.input_reg(band, REG_NOTCH_GAIN), 32'(gain));
  endtask

  task write_at(longint unsigned at);
    env.bus.write_ok(env.input_reg(band, REG_NOTCH_AT_LO), at[31:0]);
    env.bus.write_ok(env.input_reg(band, REG_NOTCH_AT_HI), 32'(at >> 32));
  endtask

  // A commit well ahead of every sample driven so far; the model judges it too
  task commit_ahead(longint unsigned ahead);
    bit [1:0] resp;
    longint unsigned at;
    at = env.monitor[band].count + ahead;
    write_at(at);
    env.bus.write(env.input_reg(band, REG_NOTCH_COMMIT), 32'h1, resp);
    if (resp != 2'b00) jsh_check::fail($sformatf("notch commit at %0d answered %0d", at, resp));
  endtask

  // A commit well behind the index, refused with COMMIT_LATE
  task commit_late();
    longint unsigned index;
    test.index_now(band, index);
    write_at(index - 1000);
    test.expect_write_refused(env.input_reg(band, REG_NOTCH_COMMIT), 32'h1, 7, "late notch commit");
  endtask

  // The cascade's registers against the model, with the band's samples through the cascade but
  // for the last ones, which stay in the blanker's delay line
  task check_state(string where);
    longint unsigned index;
    jsh_notch_cascade notch;
    bit [31:0] value;
    env.adc[band].enable = 0;
    #(4us);
    test.index_now(band, index);
    if (index != env.monitor[band].count)
      jsh_check::fail($sformatf("%s: index %0d with %0d samples driven", where, index,
                                env.monitor[band].count));
    env.model.bands[band].run_notch((index > BLANK_DELAY) ? index - BLANK_DELAY : 0);
    notch = env.model.bands[band].notch;
    for (int s = 0; s < NOTCH_SECTIONS; s++) begin
      test.expect_reg(section_reg(REG_NOTCH_W0, s), notch.sections[s].w, $sformatf("%s NOTCH_W%0d",
                      where, s));
      test.expect_reg(section_reg(REG_NOTCH_PIN0, s), notch.sections[s].pin, $sformatf(
                      "%s NOTCH_PIN%0d", where, s));
      test.expect_reg(section_reg(REG_NOTCH_POUT0, s), notch.sections[s].pout, $sformatf(
                      "%s NOTCH_POUT%0d", where, s));
    end
    test.expect_reg(env.input_reg(band, REG_NOTCH_STATUS), notch.status(), $sformatf(
                    "%s NOTCH_STATUS", where));
    test.expect_reg(env.input_reg(band, REG_NOTCH_SATURATED), notch.saturated, $sformatf(
                    "%s NOTCH_SATURATED", where));
    env.bus.read_ok(REG_IRQ_STATUS, value);
    if (value[IRQ_NOTCH_B0+band] != (notch.rises > 0))
      jsh_check::fail($sformatf("%s: IRQ_NOTCH_B%0d is %0b after %0d detector rises", where, band,
                                value[IRQ_NOTCH_B0+band], notch.rises));
    $display("%s: w %08h %08h, powers %0d/%0d %0d/%0d, detect %0b%0b, %0d saturated, %0d rises, %0d notched, %0d bypassed",
             where, notch.sections[0].w, notch.sections[1].w, notch.sections[0].pin,
             notch.sections[0].pout, notch.sections[1].pin, notch.sections[1].pout,
             notch.sections[1].detect, notch.sections[0].detect, notch.saturated, notch.rises,
             notch.notched_samples, notch.bypassed_samples);
    env.adc[band].enable = 1;
  endtask

  function void sample_coverage(string name);
    env.sample_notch();
    env.notch_cov.report(name);
  endfunction
endclass

// Tracking through a jammed band's cascade, with the flag of its measurement records counted
virtual class jsh_notch_test extends jsh_error_test;
  int band = 0;
  int width = 4;
  real tracking_ms = 8.0;
  longint notched_records = 0;
  longint plain_records = 0;
  jsh_notch_host host;

  function new(string name);
    super.new(name);
  endfunction

  // Tracking scenario, and the noise level of the chapter's settings table: 3 (v units) per
  // component at 4 bits and 1 at 2 bits
  function void setup_tracking(int channels);
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
    end
    plan_channels(channels);
    cfg.bands[band].width = width;
    cfg.bands[band].encoding = 1;
    cfg.bands[band].quantizer_scale = (width == 4) ? 2.0 / (3.0 * 0.28) : 2.0;
    cfg.watchdog_cycles = longint'((tracking_ms + 3.0) * 333.0e3) + 3_000_000;
  endfunction

  virtual task body();
    host = new(this, band);
    super.body();
  endtask

  virtual function void inspect(jsh_record record);
    if (record.rtype() != REC_MEAS || record.band() != band) return;
    if (record.words[0][40+REC_FLAG_NOTCH]) notched_records++;
    else plain_records++;
  endfunction

  function void expect_flagged_records();
    $display("band %0d measurement records: %0d notched, %0d plain", band, notched_records,
             plain_records);
    if (notched_records == 0) jsh_check::fail("no measurement record carries the notch flag");
    if (plain_records == 0) jsh_check::fail("every measurement record carries the notch flag");
  endfunction
endclass

// Tracking with one or two CW tones in band, adaptive or automatic sections
class jsh_test_notch_track extends jsh_notch_test;
  int tones;
  int mode;

  function new(string name, int width, int tones, int mode);
    super.new(name);
    this.width = width;
    this.tones = tones;
    this.mode = mode;
  endfunction

  function void setup();
    setup_tracking(6);
  endfunction

  task scenario_body();
    real first_hz;
    real second_hz;
    int m;
    first_hz = host.slot_hz(-4) + 281.25e3;
    second_hz = host.slot_hz(3) - 140.0e3;
    m = (width == 4) ? 3 : 0;
    env.adc[band].add_tone(first_hz, 15.0);
    if (tones == 2) env.adc[band].add_tone(second_hz, 10.0);

    // Records before the commit come through unchanged, those after through the cascade
    start_tracking();
    run_ms(1.0);
    host.stage(0, host.ctrl_word(mode, 5, m, 10), host.freq_word(first_hz + 400.0e3));
    host.stage(1, host.ctrl_word((tones == 2) ? mode : NOTCH_OFF, 5, m, 10), host.freq_word(second_hz - 300.0e3));
    host.stage_gain((width == 4) ? 320 : 640);
    host.commit_ahead(4000);
    run_ms(tracking_ms);
    host.check_state("after tracking");
    expect_flagged_records();
    host.sample_coverage(name);
  endtask
endclass

// A tone on the centre of a tracked satellite's slot
class jsh_test_notch_slot_centre extends jsh_notch_test;
  function new(string name = "notch_slot_centre");
    super.new(name);
  endfunction

  function void setup();
    setup_tracking(4);
  endfunction

  task scenario_body();
    jsh_sat sat;
    real hz;
    sat = env.scenario.find(cfg.plans[0].sat);
    hz = host.slot_hz(sat.slot);
    $display("tone on slot %0d at %.1f kHz, satellite %0d", sat.slot, hz / 1.0e3, sat.id);
    env.adc[band].add_tone(hz, 15.0);
    start_tracking();
    run_ms(0.5);
    host.stage(0, host.ctrl_word(NOTCH_ADAPTIVE, 5, 3, 10), host.freq_word(hz - 200.0e3));
    host.commit_ahead(2000);
    run_ms(tracking_ms);
    host.check_state("tone on the slot centre");
    expect_flagged_records();
    host.sample_coverage(name);
  endtask
endclass

// Settings changed in mid-traffic, a late commit and a commit while one is pending
class jsh_test_notch_commit extends jsh_notch_test;
  function new(string name = "notch_commit");
    super.new(name);
  endfunction

  function void setup();
    setup_tracking(6);
  endfunction

  task scenario_body();
    real hz;
    hz = host.slot_hz(-2) + 281.25e3;
    env.adc[band].add_tone(hz, 15.0);
    start_tracking();
    run_ms(0.5);
    host.stage(0, host.ctrl_word(NOTCH_ADAPTIVE, 5, 3, 10), host.freq_word(hz + 250.0e3));
    host.commit_ahead(2000);
    run_ms(2.0);

    // Mode, step and gain change together at one sample
    host.stage(0, host.ctrl_word(NOTCH_AUTOMATIC, 4, 2, 9, 160, 1), 0);
    host.stage(1, host.ctrl_word(NOTCH_FIXED, 6), host.freq_word(host.slot_hz(2)));
    host.stage_gain(320);
    host.commit_ahead(3000);
    run_ms(2.0);
    host.check_state("after the change");

    // Refused commits leave the settings in force
    host.stage(0, host.ctrl_word(NOTCH_OFF), 0);
    host.commit_late();
    host.commit_ahead(40000);
    expect_write_refused(env.input_reg(band, REG_NOTCH_COMMIT), 32'h1, 4, "notch commit while pending");
    run_ms(3.0);
    host.check_state("after the refusals");
    expect_flagged_records();
    host.sample_coverage(name);
  endtask
endclass

// An ADC reset in mid-run: channels stop with INPUT_LOST, the cascade clears its memories and
// keeps its frequencies, and the host reads the band in the first core cycle after the release
class jsh_test_notch_adc_reset extends jsh_notch_test;
  function new(string name = "notch_adc_reset");
    super.new(name);
  endfunction

  function void setup();
    setup_tracking(6);
  endfunction

  task scenario_body();
    longint unsigned from_sample;
    longint unsigned index;
    bit [31:0] status;
    bit [31:0] value;
    bit [1:0] resp;
    bit [7:0] old_gen;
    real hz;
    hz = host.slot_hz(-5) + 281.25e3;
    env.adc[band].add_tone(hz, 15.0);
    start_tracking();
    run_ms(0.5);
    host.stage(0, host.ctrl_word(NOTCH_AUTOMATIC, 5, 3, 9), host.freq_word(hz + 200.0e3));
    host.commit_ahead(2000);
    run_ms(2.0);
    host.check_state("before the ADC reset");

    // The driver stops first, so the FIFO is empty and nothing is flushed
    pause_polling();
    from_sample = env.model.bands[band].index_seen;
    old_gen = env.model.bands[band].tbgen;
    clear_irq(IRQ_TIMEBASE_B0 + band);
    env.adc[band].enable = 0;
    #(4us);
    index_now(band, index);
    if (index != env.monitor[band].count) jsh_check::fail("samples left in the FIFO before the reset");
    env.model.bands[band].run_notch((index > BLANK_DELAY) ? index - BLANK_DELAY : 0);
    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 0;
    repeat (20) @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 1;
    @(posedge env.core_vif.clk);
    env.bus.read(host.section_reg(REG_NOTCH_W0, 0), value, resp);
    if (resp != 2'b00) jsh_check::fail("NOTCH_W0 read right after the ADC reset answered an error");
    if (value != env.model.bands[band].notch.sections[0].w)
      jsh_check::fail($sformatf("NOTCH_W0 0x%08h right after the ADC reset, the model has 0x%08h",
                                value, env.model.bands[band].notch.sections[0].w));
    #(3us);

    adopt_error_stops(band, STOP_INPUT_LOST, from_sample);
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    env.model.bands[band].tbgen = status[15:8];
    record_check.open_tbgen_window(band, from_sample, index + 4 * BLOCK_SAMPLES, old_gen);
    expect_irq(IRQ_CH_ERROR_STOP, 1, "channels stopped by the ADC reset");

    env.adc[band].enable = 1;
    start_checked_polling();
    #(20us);
    foreach (cfg.plans[p]) if (cfg.plans[p].band == band) env.start_on_truth(cfg.plans[p]);
    run_ms(2.0);
    host.check_state("after the ADC reset");
    expect_flagged_records();
    host.sample_coverage(name);
  endtask
endclass

// A core reset alone in mid-traffic with the notch in use: everything of the reset test, and
// afterwards the cascade's registers at their reset values
class jsh_test_notch_core_reset extends jsh_test_err_reset_core;
  function new(string name = "notch_core_reset");
    super.new(name);
  endfunction

  function void setup();
    super.setup();
    cfg.bands[0].width = 4;
    cfg.bands[0].encoding = 1;
    cfg.bands[0].quantizer_scale = 2.0 / (3.0 * 0.28);
  endfunction

  task scenario_body();
    bit [1:0] resp;
    real hz;
    hz = jsh_frontend::slot_if(0, 0) + 281.25e3;
    env.adc[0].add_tone(hz, 15.0);
    env.bus.write_ok(env.input_reg(0, REG_NOTCH_CTRL0), 32'h80A0_0352);
    env.bus.write_ok(env.input_reg(0, REG_NOTCH_FREQ0),
                     jsh_frontend::word(jsh_frontend::wrap_unit(hz / cfg.bands[0].rate_hz)));
    env.bus.write_ok(env.input_reg(0, REG_NOTCH_AT_LO), 32'(env.monitor[0].count + 2000));
    env.bus.write(env.input_reg(0, REG_NOTCH_COMMIT), 1, resp);
    if (resp != 2'b00) jsh_check::fail("notch commit refused");
    super.scenario_body();
    expect_reg(env.input_reg(0, REG_NOTCH_CTRL0), 32'(NOTCH_CTRL_RESET), "NOTCH_CTRL0 after the reset");
    expect_reg(env.input_reg(0, REG_NOTCH_FREQ0), 0, "NOTCH_FREQ0 after the reset");
    expect_reg(env.input_reg(0, REG_NOTCH_W0), 0, "NOTCH_W0 after the reset");
    expect_reg(env.input_reg(0, REG_NOTCH_GAIN), 32'(NOTCH_GAIN_RESET), "NOTCH_GAIN after the reset");
    expect_reg(env.input_reg(0, REG_NOTCH_SATURATED), 0, "NOTCH_SATURATED after the reset");
    expect_reg(env.input_reg(0, REG_NOTCH_STATUS), 0, "NOTCH_STATUS after the reset");
  endtask
endclass

// Calibration while band 0's cascade adapts: the run's interval passes the cascade unchanged, the
// tables match the model, and after the interval the cascade notches again
class jsh_test_notch_cal extends jsh_test_cal_run;
  jsh_notch_host host;

  function new(string name = "notch_cal");
    super.new(name, 2, 20.0e6, 0);
    lead_ms = 1.0;
  endfunction

  task scenario_body();
    jsh_notch_cascade notch;
    real hz;
    host = new(this, 0);
    hz = host.slot_hz(-3) + 281.25e3;
    env.adc[0].add_tone(hz, 12.0);
    host.stage(0, jsh_notch_host::ctrl_word(NOTCH_ADAPTIVE, 5, 0, 10), host.freq_word(hz + 300.0e3));
    host.stage_gain(640);
    host.commit_ahead(2000);
    super.scenario_body();
    run_ms(1.0);
    host.check_state("after the run");
    notch = env.model.bands[0].notch;
    if (notch.bypassed_samples == 0) jsh_check::fail("no sample bypassed in the calibration interval");
    if (!notch.notched) jsh_check::fail("the cascade does not notch after the interval");
    host.sample_coverage(name);
  endtask
endclass

// The strong tone of the acquisition's tone_clipped case, 13 dB over the baseband noise of the
// slot of a 45 dB-Hz satellite, with band 0's cascade adapting on it before the capture. Every
// satellite must be found in its cell and no entry may lie away from a satellite.
class jsh_test_notch_acq extends jsh_test_acq_search;
  jsh_notch_host host;

  function new(string name = "notch_acq");
    super.new(name, "acq_slots.scn", 20.0e6, 4, 4, 1641, 44.0);
    cfg.bands[0].quantizer_scale = 2.0;
  endfunction

  // Entries more than four cells or two rows from every satellite of their slot
  function int wrong_entries();
    jsh_sat sat;
    longint unsigned driven_at_start;
    real truth_cell;
    real distance;
    real rows;
    bit near;
    int wrong = 0;
    driven_at_start = acq.start + env.adc[0].driven - env.monitor[0].count;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!slot_mask[slot]) continue;
      foreach (acq.model.lists[slot][e]) begin
        near = 0;
        foreach (env.scenario.sats[k]) begin
          sat = env.scenario.sats[k];
          if (sat.band != 0 || sat.slot + 7 != slot) continue;
          truth_cell = -2.0 * env.adc[0].code_at(sat, driven_at_start) * 1024.0 / 511.0;
          distance = real'(acq.model.lists[slot][e].code_cell) - truth_cell;
          distance = distance - 2048.0 * $floor((distance + 1024.0) / 2048.0);
          rows = (real'(acq.model.lists[slot][e].doppler) * 500.0 -
                  env.adc[0].doppler_at(sat, driven_at_start)) / 500.0;
          if (distance <= 4.0 && distance >= -4.0 && rows <= 2.0 && rows >= -2.0) near = 1;
        end
        if (!near) wrong++;
      end
    end
    return wrong;
  endfunction

  task acq_body();
    real hz;
    int wrong;
    host = new(this, 0);
    hz = host.slot_hz(1) + 100.0e3;
    env.adc[0].add_tone(hz, 13.0 - 10.0 * $log10(cfg.bands[0].rate_hz / 1.024e6));
    host.stage(0, jsh_notch_host::ctrl_word(NOTCH_ADAPTIVE, 5, 0, 10), host.freq_word(hz + 150.0e3));
    host.stage_gain(640);
    host.commit_ahead(400);
    run_ms(3.0);
    host.check_state("before the capture");
    super.acq_body();
    wrong = wrong_entries();
    $display("%0d entries away from every satellite", wrong);
    if (wrong != 0) jsh_check::fail($sformatf("%0d wrong entries with the notch in use", wrong));
  endtask
endclass

// An ADC reset aborts a calibration run while band 0's section adapts: the sequencer ends the
// interval from the index, so the cascade notches again soon after the run. The abort tests
// leave the run out of the model, so the interval is handed to it from CAL_S0 and CAL_END.
class jsh_test_notch_cal_adc_reset extends jsh_test_cal_abort_adc_reset;
  jsh_notch_host host;

  function new(string name = "notch_cal_adc_reset");
    super.new(name);
  endfunction

  task scenario_body();
    jsh_notch_cascade notch;
    jsh_cal_interval interval;
    longint unsigned s0;
    longint unsigned finish;
    real hz;
    host = new(this, 0);
    hz = host.slot_hz(-3) + 281.25e3;
    env.adc[0].add_tone(hz, 12.0);
    host.stage(0, jsh_notch_host::ctrl_word(NOTCH_ADAPTIVE, 5, 0, 10), host.freq_word(hz + 300.0e3));
    host.stage_gain(640);
    host.commit_ahead(2000);
    super.scenario_body();

    read64(jsh_cal_regs::s0_lo(0), s0);
    read64(jsh_cal_regs::end_lo(0), finish);
    $display("aborted run: S0 %0d, end %0d", s0, finish);
    if (env.model.bands[0].cal.intervals.size() != 0)
      jsh_check::fail("the model already holds an interval of the aborted run");
    interval = new();
    interval.s0 = s0;
    interval.finish = finish;
    env.model.bands[0].cal.intervals.push_back(interval);

    run_ms(1.0);
    host.check_state("after the aborted run");
    notch = env.model.bands[0].notch;
    if (notch.bypassed_samples == 0) jsh_check::fail("no sample bypassed in the calibration interval");
    if (!notch.notched) jsh_check::fail("the cascade does not notch after the aborted run");
    host.sample_coverage(name);
  endtask
endclass

function automatic jsh_test jsh_make_notch_test(string name);
  case (name)
    "notch_adaptive_4bit": begin
      jsh_test_notch_track test = new(name, 4, 1, NOTCH_ADAPTIVE);
      return test;
    end
    "notch_automatic_4bit": begin
      jsh_test_notch_track test = new(name, 4, 2, NOTCH_AUTOMATIC);
      return test;
    end
    "notch_adaptive_2bit": begin
      jsh_test_notch_track test = new(name, 2, 2, NOTCH_ADAPTIVE);
      return test;
    end
    "notch_automatic_2bit": begin
      jsh_test_notch_track test = new(name, 2, 1, NOTCH_AUTOMATIC);
      return test;
    end
    "notch_slot_centre": begin
      jsh_test_notch_slot_centre test = new();
      return test;
    end
    "notch_commit": begin
      jsh_test_notch_commit test = new();
      return test;
    end
    "notch_adc_reset": begin
      jsh_test_notch_adc_reset test = new();
      return test;
    end
    "notch_acq": begin
      jsh_test_notch_acq test = new();
      return test;
    end
    "notch_cal_adc_reset": begin
      jsh_test_notch_cal_adc_reset test = new();
      return test;
    end
    "notch_cal": begin
      jsh_test_notch_cal test = new();
      return test;
    end
    "notch_core_reset": begin
      jsh_test_notch_core_reset test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
