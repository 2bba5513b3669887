// Pulse blanker at the top level: pulsed bands tracked, captured and calibrated through the blanker

// Host side of one band's blanker: staging, the commit it shares with the notch, and the
// registers against the model
class jsh_blanker_host;
  jsh_error_test test;
  jsh_env env;
  int band;
  jsh_notch_host notch;

  function new(jsh_error_test test, int band);
    this.test = test;
    this.env = test.env;
    this.band = band;
    notch = new(test, band);
  endfunction

  static function bit [31:0] ctrl_word(int l = 4, int p = 15, int a = 16, int r = 40);
    return 32'(1 | (l << 4) | (p << 8) | (a << 16) | (r << 24));
  endfunction

  // Mean power of the noise alone in v^2 units, loaded by the first commit so that the
  // threshold is right from the start instead of after 2^A samples
  task stage(bit [31:0] ctrl, real noise_mean, int post = 32, int max_length = 4096);
    env.bus.write_ok(env.input_reg(band, REG_BLANK_CTRL), ctrl);
    env.bus.write_ok(env.input_reg(band, REG_BLANK_POST), 32'(post));
    env.bus.write_ok(env.input_reg(band, REG_BLANK_MAXLEN), 32'(max_length));
    env.bus.write_ok(env.input_reg(band, REG_BLANK_MEAN), 32'(longint'(noise_mean * 4194304.0)));
  endtask

  task commit_ahead(longint unsigned ahead);
    notch.commit_ahead(ahead);
  endtask

  // The blanker's registers against the model, with every sample of the band through it but
  // the last 32, which wait in the delay line while the ADC is held
  task check_state(string where, bit check_irq = 1);
    longint unsigned index;
    jsh_blanker_model blanker;
    bit [31:0] value;
    bit [15:0] offsets[4] = '{REG_BLANK_LEVEL, REG_BLANK_COUNT, REG_BLANK_PULSES, REG_BLANK_STATUS};
    env.adc[band].enable = 0;
    #(4us);
    test.index_now(band, index);
    if (index != env.monitor[band].count)
      jsh_check::fail($sformatf(
                      "%s: index %0d with %0d samples driven", where, index, env.monitor[band].count
                      ));
    env.model.bands[band].run_notch((index > BLANK_DELAY) ? index - BLANK_DELAY : 0);
    blanker = env.model.bands[band].blanker;
    foreach (offsets[k]) begin
      test.expect_reg(env.input_reg(band, offsets[k]), blanker.read(offsets[k]), $sformatf(
                      "%s band %0d blanker register", where, band));
    end
    if (check_irq) begin
      env.bus.read_ok(REG_IRQ_STATUS, value);
      if (value[IRQ_BLANK_B0+band] != (env.model.bands[band].blank_irqs > 0))
        jsh_check::fail($sformatf(
                        "%s: IRQ_BLANK_B%0d is %0b after %0d releases",
                        where,
                        band,
                        value[IRQ_BLANK_B0+band],
                        env.model.bands[band].blank_irqs
                        ));
    end
    $display("%s: band %0d mean %.2f, %0d flagged, %0d pulses, %0d releases, status %04b", where,
             band, real'(blanker.mean) / 4194304.0, blanker.flagged_count, blanker.pulses,
             blanker.releases, blanker.status() [3:0]);
    env.adc[band].enable = 1;
  endtask
endclass

// What the records of a run showed of the blanker
class jsh_blank_tally;
  longint tic_records[NUM_BANDS];
  longint tic_flagged[NUM_BANDS];
  longint blanked_dumps = 0;
  longint coasted_only = 0;
  longint blanked_meas = 0;

  function new();
    foreach (tic_records[b]) begin
      tic_records[b] = 0;
      tic_flagged[b] = 0;
    end
  endfunction

  // Word 5 itself is compared with the model by the scoreboard
  function void take(jsh_record record);
    int band;
    bit [3:0] flags;
    band  = int'(record.words[0][40]);
    flags = record.words[0][43:40];
    case (record.rtype())
      REC_TIC: begin
        tic_records[band]++;
        if (record.words[5][31:0] != 0) tic_flagged[band]++;
      end
      REC_DUMP: begin
        if (flags[REC_FLAG_BLANKED]) blanked_dumps++;
        if (flags[REC_FLAG_BLANKED] && !flags[REC_FLAG_COASTED]) coasted_only++;
      end
      REC_MEAS: if (flags[REC_FLAG_BLANKED]) blanked_meas++;
      default:  ;
    endcase
  endfunction

  function void report();
    foreach (tic_records[b])
    $display(
        "band %0d: %0d TIC records, %0d with flagged samples", b, tic_records[b], tic_flagged[b]
    );
    $display("records: %0d dumps coasted for blanking, %0d measurements after one", blanked_dumps,
             blanked_meas);
    if (coasted_only != 0)
      jsh_check::fail($sformatf("%0d dump records blanked without the coasted flag", coasted_only));
  endfunction
endclass

// Noise at the levels of the chapter: 3 (v units) per component at 4 bits with a mean power
// near 18, and a step of two sigma at 2 bits with a mean near 2.7
function automatic real jsh_noise_mean(int width);
  return (width == 4) ? 18.0 : 2.7;
endfunction

function automatic real jsh_noise_scale(int width);
  return (width == 4) ? 2.0 / (3.0 * 0.28) : 2.0;
endfunction

// Tracking a pulsed band: every record, TIC count and blanker register against the model
virtual class jsh_blanker_test extends jsh_error_test;
  bit pulsed[NUM_BANDS];
  jsh_blanker_host hosts[NUM_BANDS];
  jsh_blank_tally tally = new();
  real tracking_ms = 4.0;

  function new(string name);
    super.new(name);
    foreach (pulsed[b]) pulsed[b] = 0;
  endfunction

  function void setup_tracking(string scenario, int channels, int closed);
    cfg.scenario_path = case_file(scenario);
    if (NUM_BANDS == 2) cfg.bands[1].used = 1;
    cfg.bands[0].used = 1;
    plan_channels(channels);
    for (int c = 0; c < closed; c++) cfg.plans[c].mode = MODE_CLOSED;
    cfg.dump_records = 1;
    cfg.watchdog_cycles = longint'((tracking_ms + 3.0) * 333.0e3) + 3_000_000;
  endfunction

  function void set_width(int band, int width);
    cfg.bands[band].width = width;
    cfg.bands[band].encoding = 1;
    cfg.bands[band].quantizer_scale = jsh_noise_scale(width);
  endfunction

  virtual function void inspect(jsh_record record);
    tally.take(record);
  endfunction

  task enable_blanker(int band, int ratio = 40, int post = 32, int max_length = 4096);
    pulsed[band] = 1;
    hosts[band]  = new(this, band);
    hosts[band].stage(jsh_blanker_host::ctrl_word(4, 15, 16, ratio), jsh_noise_mean(
                      cfg.bands[band].width), post, max_length);
    hosts[band].commit_ahead(2000);
  endtask

  task check_blankers(string where);
    foreach (pulsed[b]) if (pulsed[b]) hosts[b].check_state(where);
  endtask

  // Dumps of the model's tracking channels by their share of flagged samples
  function void dump_kinds(output int partly, output int half, output int whole);
    partly = 0;
    half   = 0;
    whole  = 0;
    foreach (env.model.channels[c]) begin
      partly += env.model.channels[c].dumps_partly_blanked;
      half += env.model.channels[c].dumps_half_blanked;
      whole += env.model.channels[c].dumps_wholly_blanked;
    end
  endfunction

  // After the final checks, which have compared every record
  task close_run();
    int partly;
    int half;
    int whole;
    tally.report();
    dump_kinds(partly, half, whole);
    $display("model dumps: %0d partly blanked, %0d with a half wholly blanked, %0d wholly blanked",
             partly, half, whole);
    foreach (pulsed[b]) begin
      if (!pulsed[b]) continue;
      if (tally.tic_flagged[b] == 0)
        jsh_check::fail($sformatf("band %0d: no TIC record counts a flagged sample", b));
    end
    env.sample_notch();
    env.blank_cov.report(name);
  endtask

  virtual task body();
    record_check = new(env);
    scenario_body();
    finish_checked();
    close_run();
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask
endclass

// Pulse trains of the scenario on every band: L1 alone on the small build, L1 and the radar
// pulses of L2 on the large one. Every pulse after the commit must be counted.
class jsh_test_blank_train extends jsh_blanker_test;
  longint unsigned pulses_before[NUM_BANDS];

  function new(string name = "blank_train");
    super.new(name);
  endfunction

  function void setup();
    setup_tracking((NUM_BANDS == 2) ? "pulses_large.scn" : "pulses_small.scn",
                   (NUM_BANDS == 2) ? 6 : 4, 2);
    set_width(0, (NUM_BANDS == 2) ? 2 : 4);
    if (NUM_BANDS == 2) set_width(1, 4);
  endfunction

  function longint unsigned driven_pulses(int band);
    longint unsigned count = 0;
    foreach (env.adc[band].trains[k]) count += env.adc[band].trains[k].pulses;
    return count;
  endfunction

  task scenario_body();
    foreach (env.adc[b]) begin
      foreach (env.adc[b].trains[k]) $display("pulse train on %s", env.adc[b].trains[k].describe());
      if (env.adc[b].trains.size() > 0 && cfg.bands[b].used) enable_blanker(b);
    end
    foreach (pulsed[b]) pulses_before[b] = driven_pulses(b) + 2;
    start_tracking();
    run_ms(tracking_ms / 2.0);
    check_blankers("in mid-run");
    run_ms(tracking_ms / 2.0);
    check_blankers("at the end");
    foreach (pulsed[b]) begin
      longint unsigned driven;
      longint unsigned counted;
      if (!pulsed[b]) continue;
      driven  = driven_pulses(b) - pulses_before[b];
      counted = longint'(env.model.bands[b].blanker.pulses);
      $display("band %0d: %0d pulses driven after the commit, %0d detector rises", b, driven,
               counted);
      // Pulses of two trains may overlap and rise once; noise alone must not add rises
      if (counted < driven * 8 / 10 || counted > driven + 2)
        jsh_check::fail($sformatf("band %0d: %0d detector rises for %0d pulses", b, counted, driven
                        ));
    end
  endtask
endclass

// A 2 ms burst over the tracked band: the epochs under it are wholly blanked and those at its
// edges half blanked, all coasted, and the loops come out of it locked
class jsh_test_blank_burst extends jsh_blanker_test;
  bit [63:0] last_word1  [NUM_CHANNELS];
  bit [63:0] word1_before[NUM_CHANNELS];

  function new(string name = "blank_burst");
    super.new(name);
    tracking_ms = 9.0;
  endfunction

  function void setup();
    setup_tracking("all_small.scn", 4, 2);
    set_width(0, 4);
  endfunction

  virtual function void inspect(jsh_record record);
    super.inspect(record);
    if (record.rtype() == REC_MEAS) last_word1[record.words[0][55:48]] = record.words[1];
  endfunction

  task scenario_body();
    jsh_pulse_train burst;
    int partly;
    int half;
    int whole;
    bit [63:0] after;
    // A run through the whole burst must not release
    enable_blanker(0, 40, 32, 65535);
    start_tracking();
    run_ms(3.0);
    pause_polling();
    foreach (last_word1[c]) word1_before[c] = last_word1[c];
    start_checked_polling();
    burst = new(0, 2000.0, 1.0e9, 30.0, 0.0, 100.0, 1.1e6);
    env.adc[0].add_pulses(burst);
    run_ms(3.0);
    hosts[0].check_state("after the burst");
    run_ms(3.0);
    hosts[0].check_state("at the end");

    dump_kinds(partly, half, whole);
    if (whole == 0) jsh_check::fail("no dump with both halves flagged");
    if (half == 0) jsh_check::fail("no dump with one half wholly flagged and the other not");
    if (tally.blanked_dumps == 0) jsh_check::fail("no dump record coasted for blanking");
    if (tally.blanked_meas == 0) jsh_check::fail("no measurement record after a blanked dump");
    if (env.model.bands[0].blank_irqs != 0) jsh_check::fail("the burst released the blanker");

    // The loops coast through the burst: every closed-loop channel keeps its state and its
    // locks and comes out of it on the satellite's Doppler
    pause_polling();
    foreach (cfg.plans[p]) begin
      int c;
      bit [31:0] doppler;
      real error_hz;
      jsh_sat sat;
      c = cfg.plans[p].ch;
      if (cfg.plans[p].mode != MODE_CLOSED) continue;
      after = last_word1[c];
      sat   = env.scenario.find(cfg.plans[p].sat);
      env.bus.read_ok(WIN_LOOP + REG_LOOP_CH0 + 16'(c) * LOOP_CH_STRIDE + 16'h4, doppler);
      error_hz = real'($signed(doppler)) / 4294967296.0 * cfg.bands[0].rate_hz -
          env.adc[0].doppler_at(sat, env.monitor[0].count);
      $display(
          "channel %0d: state %0d, locks %02b before the burst, %0d and %02b after, %.1f Hz off",
          c, word1_before[c][3:2], word1_before[c][1:0], after[3:2], after[1:0], error_hz);
      if (after[3:2] != word1_before[c][3:2] || (word1_before[c][1:0] & ~after[1:0]) != 0)
        jsh_check::fail($sformatf("channel %0d lost its state or a lock through the burst", c));
      if (error_hz > 30.0 || error_hz < -30.0)
        jsh_check::fail($sformatf(
                        "channel %0d left the burst %.1f Hz off its satellite", c, error_hz));
    end
    start_checked_polling();
  endtask
endclass

// A pulse train over a tone that an adaptive section holds: the section predicts through the
// flagged samples and the records stay bit-exact
class jsh_test_blank_notch extends jsh_notch_test;
  jsh_blanker_host blank_host;
  jsh_blank_tally tally = new();

  function new(string name = "blank_notch");
    super.new(name);
    tracking_ms = 4.0;
  endfunction

  function void setup();
    setup_tracking(4);
  endfunction

  virtual function void inspect(jsh_record record);
    super.inspect(record);
    tally.take(record);
  endfunction

  task scenario_body();
    jsh_pulse_train train;
    real hz;
    hz = host.slot_hz(-4) + 281.25e3;
    env.adc[band].add_tone(hz, 8.0);
    train = new(band, 4.0, 80.0, 30.0, 8.0, 30.0, -1.3e6);
    env.adc[band].add_pulses(train);
    $display("pulse train on %s", train.describe());
    blank_host = new(this, band);
    // The tone adds its power to the mean
    blank_host.stage(jsh_blanker_host::ctrl_word(), jsh_noise_mean(width) * (1.0 + 10.0 ** 0.8));
    host.stage(0, host.ctrl_word(NOTCH_ADAPTIVE, 5, 3, 10), host.freq_word(hz + 300.0e3));
    host.stage_gain(320);
    start_tracking();
    run_ms(0.5);
    host.commit_ahead(4000);
    run_ms(tracking_ms);
    host.check_state("tone and pulses");
    blank_host.check_state("tone and pulses");
    expect_flagged_records();
    if (env.model.bands[band].blanker.flagged_count == 0) jsh_check::fail("no sample flagged");
    if (env.model.bands[band].blanker.pulses < 40) jsh_check::fail("fewer than 40 pulses detected");
    tally.report();
    if (tally.tic_flagged[band] == 0) jsh_check::fail("no TIC record counts a flagged sample");
    host.sample_coverage(name);
    env.blank_cov.report(name);
  endtask
endclass

// A calibration run on a pulsed band with the blanker on: nothing in the interval is flagged,
// the tables match the model, and pulses on both sides of it are
class jsh_test_blank_cal extends jsh_test_cal_run;
  jsh_blanker_host host;

  function new(string name = "blank_cal");
    super.new(name, 2, 20.0e6, 0);
    lead_ms = 1.0;
  endfunction

  task scenario_body();
    jsh_blanker_model blanker;
    jsh_pulse_train train;
    longint inner;
    longint early;
    longint late;
    host  = new(this, 0);
    train = new(0, 3.0, 60.0, 30.0, 6.0, 10.0, 0.9e6);
    env.adc[0].add_pulses(train);
    // The loopback sets the quantizer, so the mean settles within the lead at A = 10
    $display("quantizer scale %.2f", cfg.bands[0].quantizer_scale);
    host.stage(jsh_blanker_host::ctrl_word(4, 15, 10, 32), 2.7);
    host.commit_ahead(2000);
    super.scenario_body();
    run_ms(1.0);
    host.check_state("after the run");

    blanker = env.model.bands[0].blanker;
    inner = 0;
    early = 0;
    late = 0;
    foreach (env.model.bands[0].cal.intervals[k]) begin
      jsh_cal_interval interval;
      interval = env.model.bands[0].cal.intervals[k];
      foreach (blanker.flagged_index[n]) begin
        if (blanker.flagged_index[n] < interval.s0) early++;
        else if (blanker.flagged_index[n] < interval.finish) inner++;
        else late++;
      end
      $display("interval %0d to %0d: %0d samples flagged before, %0d inside, %0d after",
               interval.s0, interval.finish, early, inner, late);
    end
    if (env.model.bands[0].cal.intervals.size() == 0)
      jsh_check::fail("the model holds no interval");
    if (inner != 0) jsh_check::fail("samples flagged within the calibration interval");
    if (early == 0 || late == 0) jsh_check::fail("no pulse flagged on one side of the interval");
    if (blanker.bypassed_samples == 0) jsh_check::fail("no sample bypassed by the blanker");
    env.sample_notch();
    env.blank_cov.report(name);
  endtask
endclass

// A capture through a pulse train: flag beats of the snapshot against the model, and a search
// that finds every satellite
class jsh_test_blank_acq extends jsh_test_acq_search;
  jsh_blanker_host host;

  function new(string name = "blank_acq");
    super.new(name, "acq_slots.scn", 20.0e6, 4, 4, 1641, 44.0);
    cfg.bands[0].quantizer_scale = jsh_noise_scale(2);
  endfunction

  task acq_body();
    jsh_pulse_train  train;
    longint unsigned flagged;
    train = new(0, 10.0, 200.0, 30.0, 20.0, 50.0, 0.4e6);
    env.adc[0].add_pulses(train);
    $display("pulse train on %s", train.describe());
    host = new(this, 0);
    host.stage(jsh_blanker_host::ctrl_word(), jsh_noise_mean(2));
    host.commit_ahead(400);
    run_ms(1.0);
    host.check_state("before the capture");
    capture_ok(capture_ms);
    flagged = 0;
    for (longint m = 0; m < acq.length; m++)
      flagged += env.model.bands[0].blanked_at(acq.start + m);
    $display("%0d of %0d snapshot samples flagged", flagged, acq.length);
    if (flagged == 0) jsh_check::fail("no flagged sample in the snapshot");
    search_ok();
    host.check_state("after the search");
    env.sample_notch();
    env.blank_cov.report(name);
  endtask
endclass

// A continuous interferer longer than the maximum length: the blanker releases, raises its
// interrupt and shows the release in BLANK_STATUS, then blanks the pulses that follow
class jsh_test_blank_release extends jsh_blanker_test;
  function new(string name = "blank_release");
    super.new(name);
    tracking_ms = 5.0;
  endfunction

  function void setup();
    setup_tracking("all_small.scn", 4, 2);
    set_width(0, 4);
  endfunction

  task scenario_body();
    jsh_pulse_train interferer;
    jsh_pulse_train train;
    bit [31:0] status;
    longint unsigned flagged_before;
    // X of 2,000 samples (100 us) against 400 us of interference
    enable_blanker(0, 40, 32, 2000);
    start_tracking();
    run_ms(1.0);
    hosts[0].check_state("before the interferer");
    interferer = new(0, 400.0, 1.0e9, 30.0, 0.0, 20.0, 0.7e6);
    env.adc[0].add_pulses(interferer);
    run_ms(0.3);
    env.bus.read_ok(env.input_reg(0, REG_BLANK_STATUS), status);
    $display("BLANK_STATUS 0x%08h within the interferer", status);
    if (!status[3]) jsh_check::fail("BLANK_STATUS bit 3 clear 280 us into the interferer");
    expect_irq(IRQ_BLANK_B0, 1, "release");
    run_ms(0.3);
    hosts[0].check_state("after the interferer");
    if (env.model.bands[0].blank_irqs != 1) jsh_check::fail("not exactly one release");
    clear_irq(IRQ_BLANK_B0);
    flagged_before = env.model.bands[0].blanker.flagged_count;

    train = new(0, 5.0, 100.0, 30.0, 10.0, 20.0, -0.5e6);
    env.adc[0].add_pulses(train);
    run_ms(2.0);
    hosts[0].check_state("with pulses after the release", 0);
    expect_irq(IRQ_BLANK_B0, 0, "no second release");
    expect_reg(env.input_reg(0, REG_BLANK_STATUS), 0, "BLANK_STATUS release bit", 32'h8);
    if (env.model.bands[0].blanker.flagged_count < flagged_before + 15 * 100)
      jsh_check::fail("pulses after the release not blanked");
  endtask
endclass

function automatic jsh_test jsh_make_blanker_test(string name);
  case (name)
    "blank_train": begin
      jsh_test_blank_train test = new();
      return test;
    end
    "blank_burst": begin
      jsh_test_blank_burst test = new();
      return test;
    end
    "blank_notch": begin
      jsh_test_blank_notch test = new();
      return test;
    end
    "blank_cal": begin
      jsh_test_blank_cal test = new();
      return test;
    end
    "blank_acq": begin
      jsh_test_blank_acq test = new();
      return test;
    end
    "blank_release": begin
      jsh_test_blank_release test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
