// Calibration tests at the top level

// One run on every band of the build, records and tables against the model, residuals
// against the truth
class jsh_test_cal_run extends jsh_cal_test;
  int width;
  real rate_hz;
  bit judge;
  real max_ms = 21.5;
  int timeout_cycles = 0;
  // Signal between the tracking starts and the calibration start
  real lead_ms = 0.0;

  function new(string name = "cal_run", int width = 2, real rate_hz = 20.0e6, bit judge = 1);
    super.new(name);
    this.width = width;
    this.rate_hz = rate_hz;
    this.judge = judge;
  endfunction

  function void setup();
    use_bands(NUM_BANDS, rate_hz, width);
  endfunction

  task scenario_body();
    bit [NUM_BANDS-1:0] bands = '1;
    start_all();
    if (lead_ms > 0.0) run_ms(lead_ms);
    foreach (cfg.bands[b]) cal_configure(b, timeout_cycles);
    foreach (cfg.bands[b]) cal_start(b);
    wait_runs(bands, max_ms);
    run_ms(0.3);
    pause_polling();
    settle_model();
    foreach (cfg.bands[b]) begin
      check_end(b, CAL_OUTCOME_DONE);
      check_tables(b, judge);
    end
    report();
  endtask
endclass

// The small build at 40 MS/s in two batches of 7 with windows of 10 epochs
class jsh_test_cal_batch extends jsh_test_cal_run;
  function new(string name = "cal_batch40");
    super.new(name, 2, 40.0e6, 1);
    count = 7;
    epochs = 10;
    cfg.watchdog_cycles = 20_000_000;
  endfunction

  task scenario_body();
    super.scenario_body();
    $display("batched run: S0 %0d, S1 %0d, %.2f ms of signal from S0 to S1",
             loopback[0].s0_seen[$], loopback[0].s1_seen[$],
             real'(loopback[0].s1_seen[$] - loopback[0].s0_seen[$]) / rate_hz * 1.0e3);
  endtask
endclass

// Tracking channels of the band next to a run: every dump that overlaps the interval coasts,
// and the channels keep running
class jsh_test_cal_tracking extends jsh_test_cal_run;
  // Dumps of each channel as they reached memory: epoch sample and coasted flag
  longint unsigned dump_sample[NUM_CHANNELS][$];
  bit dump_coasted[NUM_CHANNELS][$];

  function new(string name = "cal_tracking");
    super.new(name, 2, 20.0e6, 0);
    lead_ms = 1.0;
  endfunction

  function void setup();
    super.setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    plan_channels(10);
    foreach (cfg.plans[p]) if (p % 2 == 0) cfg.plans[p].mode = MODE_CLOSED;
    foreach (base[b]) base[b] = 20 + 14 * b;
  endfunction

  function void inspect(jsh_record record);
    int ch;
    if (record.rtype() != REC_DUMP) return;
    ch = record.channel();
    if (ch >= NUM_CHANNELS) return;
    dump_sample[ch].push_back(record.words[2][47:0]);
    dump_coasted[ch].push_back(record.words[0][40+REC_FLAG_COASTED]);
  endfunction

  // Dumps of a channel whose epoch ends past the interval
  function int past_interval(int ch, longint unsigned finish);
    int count = 0;
    foreach (dump_sample[ch][k]) if (dump_sample[ch][k] > finish) count++;
    return count;
  endfunction

  task scenario_body();
    bit [31:0] state;
    longint unsigned finish;
    longint unsigned limit;
    longint unsigned s0;
    int coasted;
    int plain;
    int returned;
    int ch;
    bit waiting;
    super.scenario_body();

    // Signal until every channel has a dump past the interval end and one has two
    start_cal_polling();
    limit = env.monitor[0].count + longint'(1.4e-3 * rate_hz);
    do begin
      run_ms(0.1);
      waiting = 1;
      foreach (cfg.plans[p]) begin
        ch = cfg.plans[p].ch;
        finish = loopback[cfg.plans[p].band].s1_seen[$] + latency[cfg.plans[p].band] + 1;
        if (past_interval(ch, finish) > 1) waiting = 0;
      end
      foreach (cfg.plans[p]) begin
        ch = cfg.plans[p].ch;
        finish = loopback[cfg.plans[p].band].s1_seen[$] + latency[cfg.plans[p].band] + 1;
        if (past_interval(ch, finish) == 0) waiting = 1;
      end
    end while (waiting && env.monitor[0].count < limit);
    pause_polling();

    returned = 0;
    foreach (cfg.plans[p]) begin
      ch = cfg.plans[p].ch;
      env.bus.read_ok(chan_reg(ch, REG_CH_STATE), state);
      if (state[1:0] != CH_ACTIVE)
        jsh_check::fail($sformatf("tracking channel %0d not active after the run", ch));
      s0 = loopback[cfg.plans[p].band].s0_seen[$];
      finish = loopback[cfg.plans[p].band].s1_seen[$] + latency[cfg.plans[p].band] + 1;
      coasted = 0;
      plain = 0;
      foreach (dump_coasted[ch][k]) begin
        coasted += dump_coasted[ch][k];
        if (dump_sample[ch][k] <= s0 && !dump_coasted[ch][k]) plain++;
      end
      $display("channel %0d: %0d of %0d dumps coasted, %0d plain before S0, interval end %0d", ch,
               coasted, dump_sample[ch].size(), plain, finish);
      if (coasted < 15) jsh_check::fail($sformatf("channel %0d coasted only %0d dumps", ch, coasted));
      if (plain == 0) jsh_check::fail($sformatf("channel %0d has no plain dump before S0", ch));
      if (past_interval(ch, finish) == 0) begin
        jsh_check::fail($sformatf("channel %0d: no dump past the interval end", ch));
        continue;
      end

      // The first dump that ends past the interval began inside it, and the next one is plain
      foreach (dump_sample[ch][k]) begin
        if (dump_sample[ch][k] <= finish) continue;
        $display("channel %0d: first dump past the end at %0d, epoch began at %0d, coasted %0d",
                 ch, dump_sample[ch][k], (k > 0) ? dump_sample[ch][k-1] : 0, dump_coasted[ch][k]);
        if (k == 0 || dump_sample[ch][k-1] >= finish || !dump_coasted[ch][k])
          jsh_check::fail($sformatf(
                          "channel %0d: the first dump past the interval is not a coasted one that began inside it",
                          ch));
        if (k + 1 < dump_sample[ch].size()) begin
          returned++;
          if (dump_coasted[ch][k+1])
            jsh_check::fail($sformatf("channel %0d: dump at %0d coasted after the interval", ch,
                                      dump_sample[ch][k+1]));
        end
        break;
      end
    end
    // Within 20 ms of signal only some channels reach their second dump past the end
    $display("%0d channels showed a plain dump after the interval", returned);
    if (returned == 0) jsh_check::fail("no channel showed a plain dump after the interval");
  endtask
endclass

// A run that commits, then a second start that is aborted before its enable. A complete run
// is 20 ms of signal, so the second run sends none: the ADC strobe is paused, and the sample
// index cannot move to let the generator start.
class jsh_test_cal_second_run extends jsh_cal_test;
  function new(string name = "cal_second_run");
    super.new(name);
  endfunction

  function void setup();
    use_bands(1, 20.0e6, 2);
  endfunction

  // A start with the ADC strobe paused, answered by a host abort before the enable
  task start_and_abort();
    int phase;
    int outcome;
    bit [31:0] value;
    // The earlier run's channels drain to their stop blocks first, or admission still
    // counts them, and the model takes their stops
    for (int m = 0; m < count; m++) wait_idle(base[0] + m);
    #(20us);
    settle_model();
    adc_pause(0);
    cal_start(0);
    #(5us);
    env.bus.read_ok(jsh_cal_regs::status(0), value);
    if (value[2:0] != 1 || value[29:16] != 0)
      jsh_check::fail($sformatf("CAL_STATUS 0x%08h before the enable, expected phase 1 and no slot solved",
                                value));
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    do begin
      #(5us);
      cal_status(0, phase, outcome);
    end while (phase != 0);
    env.adc[0].enable = 1;
    check_quiet(0, 100.0);
  endtask

  task scenario_body();
    bit [31:0] first_tic;
    longint unsigned tic;
    start_all();
    cal_configure(0);
    cal_start(0);
    wait_runs(1, 21.5);
    pause_polling();
    settle_model();
    check_end(0, CAL_OUTCOME_DONE);
    check_tables(0, 0);
    env.bus.read_ok(jsh_cal_regs::commit_tic(0), first_tic);
    clear_irq(IRQ_CAL_DONE);
    start_cal_polling();

    // S0, S1 and the interval end keep the first run's values
    start_and_abort();
    check_end(0, CAL_ABORT_HOST);
    expect_reg(jsh_cal_regs::commit_tic(0), first_tic, "CAL_COMMIT_TIC after the second run");
    do begin
      #(20us);
      tic_count(0, tic);
    end while (tic <= longint'(first_tic));
    pause_polling();
    settle_model();
    check_tables_unchanged(0);
    report();
  endtask
endclass

// A start aborted before its enable, then a run that commits
class jsh_test_cal_second_commit extends jsh_test_cal_second_run;
  function new(string name = "cal_second_commit");
    super.new(name);
  endfunction

  task scenario_body();
    bit [31:0] value;
    start_all();
    cal_configure(0);
    start_and_abort();
    check_end(0, CAL_ABORT_HOST, 0);
    expect_reg(jsh_cal_regs::s0_lo(0), 0, "CAL_S0 after a run that sent nothing");
    clear_irq(IRQ_CAL_ABORT);

    cal_start(0);
    wait_runs(1, 21.5);
    run_ms(0.3);
    pause_polling();
    settle_model();
    check_end(0, CAL_OUTCOME_DONE);
    env.bus.read_ok(jsh_cal_regs::commit_tic(0), value);
    if (value == 0) jsh_check::fail("second run did not set CAL_COMMIT_TIC");
    check_tables(0, 0);
    report();
  endtask
endclass

// A host commit pending at the run's commit: the run retries until the bank takes it
class jsh_test_cal_commit_busy extends jsh_cal_test;
  function new(string name = "cal_commit_busy");
    super.new(name);
  endfunction

  function void setup();
    use_bands(1, 20.0e6, 2);
  endfunction

  task scenario_body();
    longint unsigned tic;
    bit [31:0] value;
    start_all();
    cal_configure(0);
    cal_start(0);
    // The window ends 20 ms after S0; a host commit of the next TIC is pending then until two
    // TICs later
    run_ms(19.5);
    tic_count(0, tic);
    env.bus.write_ok(env.nco_reg(0, REG_NCO_COMMIT), 32'(tic + 1));
    wait_runs(1, 4.0);
    run_ms(0.3);
    pause_polling();
    settle_model();
    check_end(0, CAL_OUTCOME_DONE);
    env.bus.read_ok(jsh_cal_regs::commit_tic(0), value);
    $display("host commit at TIC %0d, calibration commit at TIC %0d", tic + 1, value);
    if (longint'(value) < tic + 3)
      jsh_check::fail($sformatf("calibration committed at TIC %0d while TIC %0d was pending",
                                value, tic + 1));
    check_tables(0, 0);
    report();
  endtask
endclass

// Aborted runs leave the tables, stop the generator and end with CAL_ABORT
virtual class jsh_cal_abort_test extends jsh_cal_test;
  // On the large build band 1 calibrates at the same time and must come through the case
  // on band 0 untouched
  bit other_live = 0;

  function new(string name);
    super.new(name);
    modelled = 0;
  endfunction

  function void setup();
    use_bands(NUM_BANDS, 20.0e6, 2);
  endfunction

  task start_other();
    if (NUM_BANDS < 2) return;
    cal_configure(1);
    cal_start(1);
    other_live = 1;
  endtask

  // Band 1 ends on a host abort, or done if its run has already committed
  task end_other();
    int phase;
    int outcome;
    if (!other_live) return;
    other_live = 0;
    cal_status(1, phase, outcome);
    if (phase != 0) begin
      env.bus.write_ok(jsh_cal_regs::cmd, 32'h12);
      wait_runs(2'b10, 21.5);
      cal_status(1, phase, outcome);
    end
    if (outcome != CAL_ABORT_HOST && outcome != CAL_OUTCOME_DONE)
      jsh_check::fail($sformatf("band 1 run ended with outcome %0d beside the band 0 case", outcome));
    check_end(1, outcome, 1, 0);
  endtask

  // No record is formed while the writer is off, TIC records included, so the model expects
  // none. The model does not run the reserved channels in these tests.
  task records_off();
    env.bus.write_ok(WIN_MEAS + REG_MEAS_CTRL, 0);
    foreach (cfg.bands[b]) env.model.bands[b].tic_enable = 0;
  endtask

  // Run started on band 0 with host tables in place and no records
  task begin_run(int timeout_cycles = 0);
    start_all();
    records_off();
    preload_tables(0);
    cal_configure(0, timeout_cycles);
    cal_start(0);
    start_other();
  endtask

  // The interrupt bits are shared by the bands, so with band 1 running its own end may set
  // IRQ_CAL_DONE, and only the abort bit is checked
  task check_abort_end(int outcome, bit s1_expected);
    bit [31:0] irq;
    check_end(0, outcome, s1_expected, !other_live);
    irq_status(irq);
    if (!irq[IRQ_CAL_ABORT]) jsh_check::fail("band 0 aborted without IRQ_CAL_ABORT");
  endtask

  task end_abort(int outcome, bit s1_expected = 1);
    wait_runs(1, 21.5);
    check_abort_end(outcome, s1_expected);
    check_tables_unchanged(0);
    if (!other_live) expect_irq(IRQ_BIAS_COMMITTED, 0, "aborted run");
    check_quiet(0, 200.0);
    end_other();
    report();
  endtask
endclass

class jsh_test_cal_abort_channel extends jsh_cal_abort_test;
  function new(string name = "cal_abort_channel");
    super.new(name);
  endfunction

  task scenario_body();
    longint unsigned block;
    bit [31:0] state;
    begin_run();
    wait_channels();
    run_ms(2.0);
    env.bus.read_ok(chan_reg(base[0] + 3, REG_CH_STATE), state);
    env.model.channels[base[0] + 3].gen = state[15:8];
    env.writer_block(0, block);
    stop_at(base[0] + 3, block + 2);
    end_abort(CAL_ABORT_CHANNEL);
    check_abort_stops(0, base[0] + 3);
  endtask
endclass

class jsh_test_cal_abort_timeout extends jsh_cal_abort_test;
  function new(string name = "cal_abort_timeout");
    super.new(name);
  endfunction

  task scenario_body();
    // 5 ms of core cycles, far short of the window
    begin_run(1_665_000);
    wait_channels();
    end_abort(CAL_ABORT_TIMEOUT);
    check_abort_stops(0);
  endtask
endclass

// The band's TIC turned off in mid-run, so every commit is refused COMMIT_LATE until the
// timeout
class jsh_test_cal_commit_late extends jsh_cal_abort_test;
  function new(string name = "cal_commit_late");
    super.new(name);
  endfunction

  task scenario_body();
    // 21 ms of core cycles: the window fits, the retries then run out
    begin_run(6_993_000);
    wait_channels();
    run_ms(10.0);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_CTRL), 0);
    end_abort(CAL_ABORT_TIMEOUT);
    check_abort_stops(0);
  endtask
endclass

class jsh_test_cal_abort_adc_reset extends jsh_cal_abort_test;
  function new(string name = "cal_abort_adc_reset");
    super.new(name);
  endfunction

  task scenario_body();
    longint unsigned index;
    longint unsigned flushed;
    bit [31:0] status;
    begin_run();
    wait_channels();
    run_ms(3.0);

    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].rst_n <= 0;
    loopback[0].adc_reset();
    env.adc[0].enable = 0;
    repeat (40) @(posedge env.adc_vif[0].clk);
    if (env.adc_vif[0].dac_i !== '0 || env.adc_vif[0].dac_q !== '0)
      jsh_check::fail("DAC not at 0 in the ADC reset");
    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].rst_n <= 1;
    // A sample offered in the first cycle after the reset must not be taken
    @(negedge env.adc_vif[0].clk);
    env.adc_vif[0].valid  = 1;
    env.adc_vif[0].data_i = 4'($urandom());
    env.adc_vif[0].data_q = 4'($urandom());
    @(negedge env.adc_vif[0].clk);
    env.adc_vif[0].valid = 0;
    #(3us);

    index_now(0, index);
    flushed = env.monitor[0].count - index;
    if (flushed > 16) jsh_check::fail($sformatf("%0d samples lost across the reset", flushed));
    repeat (flushed) void'(env.model.bands[0].samples.pop_back());
    env.monitor[0].count = index;
    loopback[0].index_offset += longint'(flushed);
    env.bus.read_ok(env.input_reg(0, REG_IN_STATUS), status);
    env.model.bands[0].tbgen = status[15:8];
    env.adc[0].enable = 1;

    end_abort(CAL_ABORT_ADC_RESET, 0);
    expect_reg(jsh_cal_regs::status(0), 0, "S1 seen after an ADC reset", 32'h8);
    for (int m = 0; m < count; m++) wait_idle(base[0] + m);
  endtask
endclass

// The ADC side overruns at the start of the run, so samples and likely the first marker are
// dropped
class jsh_test_cal_abort_overrun extends jsh_cal_abort_test;
  function new(string name = "cal_abort_overrun");
    super.new(name);
  endfunction

  task scenario_body();
    real half_period;
    bit [31:0] status;
    start_all();
    records_off();
    preload_tables(0);
    cal_configure(0);
    half_period = env.adc_vif[0].half_period;
    env.adc_vif[0].half_period = 0.4;
    cal_start(0);
    start_other();
    #(4us);
    env.adc_vif[0].half_period = half_period;
    #(5us);
    env.bus.read_ok(env.input_reg(0, REG_IN_STATUS), status);
    if (status[0] != 1) jsh_check::fail("no overrun at the start of the run");
    env.model.bands[0].tbgen = status[15:8];
    expect_overrun[0] = 1;
    expect_dropped[0] = -1;
    // The run may end before the generator has started, so no S1 is required
    end_abort(CAL_ABORT_INPUT_LOST, 0);
    for (int m = 0; m < count; m++) wait_idle(base[0] + m);
  endtask
endclass

// Starts that are refused, locks while a run is in progress, and a host abort
class jsh_test_cal_refused extends jsh_cal_abort_test;
  function new(string name = "cal_refused");
    super.new(name);
  endfunction

  task expect_off(string what);
    if (loopback[0].started) jsh_check::fail($sformatf("%s: the generator started", what));
  endtask

  task scenario_body();
    longint unsigned block;
    start_all();
    records_off();
    preload_tables(0);
    start_other();

    // Arguments, the window among them: a multiple of 10, and of 20 for more than 10 slots
    count = 0;
    cal_configure(0);
    cal_start(0, CMD_BAD_ARG);
    count = 14;
    epochs = 15;
    cal_configure(0);
    cal_start(0, CMD_BAD_ARG);
    epochs = 170;
    cal_configure(0);
    cal_start(0, CMD_BAD_ARG);
    epochs = 10;
    cal_configure(0);
    cal_start(0, CMD_BAD_ARG);
    epochs = 20;
    base[0] = NUM_CHANNELS - 13;
    cal_configure(0);
    cal_start(0, CMD_BAD_ARG);
    base[0] = 0;
    expect_write_refused(jsh_cal_regs::cmd, 32'h3, CMD_BAD_ARG, "CAL_CMD op 3");
    if (NUM_BANDS == 1) expect_write_refused(jsh_cal_regs::cmd, 32'h11, CMD_BAD_ARG, "band 1");
    expect_off("bad arguments");

    // Admission: one channel and 14 reserved ones at a band rate just too high for them
    env.writer_block(0, block);
    start_plain(NUM_CHANNELS - 1, 0, 0, block + 4);
    env.bus.write_ok(sched_reg(REG_BAND_KHZ0), 32'(9 * NUM_LANES * 333000 / 150 + 1000));
    cal_configure(0);
    cal_start(0, CMD_CONFIG_REJECTED);
    expect_off("admission");
    env.bus.write_ok(sched_reg(REG_BAND_KHZ0), 20000);

    // A reserved channel that is not idle
    count = 7;
    base[0] = NUM_CHANNELS - 7;
    cal_configure(0);
    cal_start(0, CMD_BUSY);
    expect_off("busy channel");
    env.writer_block(0, block);
    stop_at(NUM_CHANNELS - 1, block + 2);
    wait_idle(NUM_CHANNELS - 1);

    // TIC off
    base[0] = 0;
    count = 14;
    cal_configure(0);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_CTRL), 0);
    cal_start(0, CMD_COMMIT_LATE);
    expect_off("TIC off");
    env.enable_tic(0);
    records_off();

    // A run in progress locks its registers and refuses a second start
    clear_irq(IRQ_CAL_ABORT);
    cal_start(0);
    wait_channels();
    expect_write_refused(jsh_cal_regs::channels(0), 32'h0CCD_0E00, CMD_WRITE_LOCKED, "CAL_CHANNELS");
    expect_write_refused(jsh_cal_regs::curve_c1(0, 0), 32'h1, CMD_WRITE_LOCKED, "CAL_CURVE_C1[0]");
    expect_write_refused(jsh_cal_regs::curve_c3(0, 13), 32'h1, CMD_WRITE_LOCKED, "CAL_CURVE_C3[13]");
    expect_write_refused(jsh_cal_regs::latency(0), 32'h1, CMD_WRITE_LOCKED, "CAL_LATENCY");
    expect_write_refused(jsh_cal_regs::timeout(0), 32'h1, CMD_WRITE_LOCKED, "CAL_TIMEOUT");
    // Admission comes first and counts the run's own channels
    expect_write_refused(jsh_cal_regs::cmd, 32'h1, (20 * count * 20000 > 9 * NUM_LANES * 333000) ?
                         CMD_CONFIG_REJECTED : CMD_BUSY, "second start");

    // Host abort
    run_ms(1.0);
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    end_abort(CAL_ABORT_HOST);
    check_abort_stops(0);
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    expect_irq(IRQ_CMD_REFUSED, 0, "abort without a run");
  endtask
endclass

// A core reset in mid-run: the generator stops within three ADC cycles, the window answers a
// read at once after the reset with its reset values, and a new run starts
class jsh_test_cal_core_reset extends jsh_cal_abort_test;
  function new(string name = "cal_core_reset");
    super.new(name);
  endfunction

  task scenario_body();
    jsh_ref_model discard;
    bit [31:0] value;
    bit [1:0] resp;
    int cycles;
    start_all();
    records_off();
    cal_configure(0);
    cal_start(0);
    wait_channels();
    run_ms(2.0);
    pause_polling();

    discard = new();
    foreach (env.monitor[b]) env.monitor[b].model = discard;
    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 0;
    other_live = 0;
    cycles = 0;
    // ADC edges that still find a sample on the DAC: two for the enable synchronizer, one
    // for the last sample and one more for its return to 0, counted from the first edge
    cycles = 0;
    forever begin
      @(posedge env.adc_vif[0].clk);
      if (env.adc_vif[0].dac_i === '0 && env.adc_vif[0].dac_q === '0) break;
      if (++cycles >= 20) break;
    end
    $display("generator output a sample at %0d ADC edges after the core reset", cycles);
    if (cycles > 4) jsh_check::fail($sformatf("generator ran %0d ADC cycles into the core reset",
                                              cycles));
    repeat (30) @(posedge env.core_vif.clk);
    foreach (env.adc[b]) env.adc[b].enable = 0;
    #(200ns);

    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 1;
    env.bus.read(jsh_cal_regs::status(0), value, resp);
    if (resp != 2'b00 || value != 0)
      jsh_check::fail($sformatf("first CAL_STATUS read after the reset gave 0x%08h, response %0d",
                                value, resp));
    #(2000ns);

    env.model = new();
    env.scoreboard = new(env.model);
    env.bus.model = env.model;
    foreach (env.monitor[b]) begin
      env.monitor[b].model = env.model;
      env.monitor[b].count = 0;
    end
    record_check.restart();
    env.starts = 0;
    expect_reg(jsh_cal_regs::channels(0), {16'd1638, 4'b0, 4'd14, 8'd0}, "CAL_CHANNELS");
    expect_reg(jsh_cal_regs::window(0), 20, "CAL_WINDOW");
    for (int i = 0; i < NUM_SLOTS; i++) begin
      expect_reg(jsh_cal_regs::curve_c1(0, i), -32'sd62259, $sformatf("CAL_CURVE_C1[%0d]", i));
      expect_reg(jsh_cal_regs::curve_c3(0, i), 0, $sformatf("CAL_CURVE_C3[%0d]", i));
    end
    expect_reg(jsh_cal_regs::latency(0), 0, "CAL_LATENCY");
    expect_reg(jsh_cal_regs::timeout(0), 8_325_000, "CAL_TIMEOUT");
    expect_reg(jsh_cal_regs::commit_tic(0), 0, "CAL_COMMIT_TIC");
    check_reset_values(0);
    if (loopback[0].running) jsh_check::fail("generator running after the core reset");

    env.configure();
    foreach (env.adc[b]) begin
      loopback[b].index_offset = longint'(env.adc[b].driven);
      env.adc[b].enable = cfg.bands[b].used;
    end
    #(20us);
    start_all();
    records_off();
    cal_configure(0);
    clear_irq(IRQ_CAL_ABORT);
    cal_start(0);
    wait_channels();
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    end_abort(CAL_ABORT_HOST);
  endtask
endclass

// A start written in the first cycle after a core reset, while an ADC reset keeps the
// generator from seeing its enable drop, is refused with BUSY. Once the ADC reset ends a
// start is taken and the generator runs.
class jsh_test_cal_reset_start extends jsh_cal_abort_test;
  function new(string name = "cal_reset_start");
    super.new(name);
  endfunction

  task scenario_body();
    jsh_ref_model discard;
    bit [31:0] value;
    bit [1:0] resp;
    // The core reset ends every run, so band 1 does not calibrate here
    start_all();
    records_off();
    preload_tables(0);
    cal_configure(0);
    cal_start(0);
    wait_channels();
    run_ms(1.0);
    pause_polling();

    discard = new();
    foreach (env.monitor[b]) env.monitor[b].model = discard;
    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].rst_n <= 0;
    loopback[0].adc_reset();
    env.adc[0].enable = 0;
    repeat (4) @(posedge env.adc_vif[0].clk);

    // The other band's samples stop too, so that none is dropped in the reset
    foreach (env.adc[b]) env.adc[b].enable = 0;
    #(1us);
    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 0;
    other_live = 0;
    repeat (3) @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 1;
    env.bus.write(jsh_cal_regs::cmd, 32'h1, resp);
    if (resp != 2'b10) jsh_check::fail($sformatf("start after the core reset answered %0d", resp));
    env.bus.read_ok(REG_REFUSAL, value);
    if (value[3:0] != 4'(CMD_BUSY))
      jsh_check::fail($sformatf("start after the core reset refused with code %0d, expected BUSY",
                                value[3:0]));
    if (loopback[0].running) jsh_check::fail("generator running in the ADC reset");

    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].rst_n <= 1;
    #(2000ns);

    env.model = new();
    env.scoreboard = new(env.model);
    env.bus.model = env.model;
    foreach (env.monitor[b]) begin
      env.monitor[b].model = env.model;
      env.monitor[b].count = 0;
    end
    record_check.restart();
    env.starts = 0;
    env.configure();
    foreach (env.adc[b]) begin
      loopback[b].index_offset = longint'(env.adc[b].driven);
      env.adc[b].enable = cfg.bands[b].used;
    end
    #(20us);
    start_all();
    records_off();
    cal_configure(0);
    clear_irq(IRQ_CAL_ABORT);
    cal_start(0);
    wait_channels();
    if (!loopback[0].running) jsh_check::fail("generator not running after the accepted start");
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    end_abort(CAL_ABORT_HOST);
  endtask
endclass

// A host abort while the input FIFO is held, so that the run's last marker arrives after the
// run has ended. The ADC strobe is paused around it, so that the FIFO holds the marker behind
// a few of the run's samples and drops nothing. The run ends with outcome HOST and S1 not
// seen, and the late marker changes nothing.
class jsh_test_cal_late_marker extends jsh_cal_abort_test;
  localparam int QUEUED = 3;

  function new(string name = "cal_late_marker");
    super.new(name);
  endfunction

  task drive_samples(int samples);
    longint unsigned target = env.adc[0].driven + longint'(samples);
    env.adc[0].enable = 1;
    wait (env.adc[0].driven >= target);
    adc_pause(0);
  endtask

  task abort_with_marker_held();
    int phase;
    int outcome;
    int runs;
    begin_run();
    wait_channels();
    run_ms(1.0);

    // Three of the run's samples, then its last marker, into the held FIFO
    adc_pause(0);
    #(1us);
    env.adc_vif[0].hold_fifo = 1;
    drive_samples(QUEUED);
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    #(2us);
    runs = loopback[0].s1_seen.size();
    env.adc[0].enable = 1;
    wait (loopback[0].s1_seen.size() > runs);
    adc_pause(0);
    do begin
      #(1us);
      cal_status(0, phase, outcome);
    end while (phase != 0);
    if (outcome != CAL_ABORT_HOST)
      jsh_check::fail($sformatf("run ended with outcome %0d, expected host abort", outcome));
    expect_reg(jsh_cal_regs::status(0), 0, "S1 seen with the FIFO held", 32'h8);
  endtask

  task check_no_overflow();
    bit [31:0] status;
    env.bus.read_ok(env.input_reg(0, REG_IN_STATUS), status);
    if (status[0]) jsh_check::fail("the held FIFO overflowed, so the stimulus did not hold");
  endtask

  task scenario_body();
    bit [31:0] s1_before;
    abort_with_marker_held();
    env.bus.read_ok(jsh_cal_regs::s1_lo(0), s1_before);
    env.adc_vif[0].hold_fifo = 0;
    #(1us);
    env.adc[0].enable = 1;
    #(20us);
    expect_reg(jsh_cal_regs::status(0), 0, "S1 seen after the run ended", 32'h8);
    expect_reg(jsh_cal_regs::s1_lo(0), s1_before, "CAL_S1 after the late marker");
    check_abort_end(CAL_ABORT_HOST, 0);
    check_no_overflow();
    for (int m = 0; m < count; m++) wait_idle(base[0] + m);
    check_tables_unchanged(0);
    check_quiet(0, 200.0);
    end_other();
    report();
  endtask
endclass

// The late marker of cal_late_marker is still held when the next run of the band is started.
// It must not be taken as that run's S0. The first run uses channels 0 to 6 and the second 7
// to 13, because the first run's channels can only reach their stop block once the FIFO
// moves again.
class jsh_test_cal_late_marker_next extends jsh_test_cal_late_marker;
  function new(string name = "cal_late_marker_next");
    super.new(name);
    count = 7;
  endfunction

  task scenario_body();
    longint unsigned s0;
    longint unsigned block;
    jsh_cal_start start;
    jsh_band_model band_model = env.model.bands[0];

    abort_with_marker_held();

    // Second run on the other channels, judged while the marker is still held
    clear_irq(IRQ_CAL_ABORT);
    base[0] = 7;
    cal_configure(0);
    cal_start(0);
    #(1us);
    env.adc_vif[0].hold_fifo = 0;
    #(1us);
    env.adc[0].enable = 1;

    wait_channels();
    run_ms(1.0);
    read64(jsh_cal_regs::s0_lo(0), s0);
    if (loopback[0].s0_seen.size() != 2) begin
      jsh_check::fail($sformatf("%0d runs seen at the DAC, expected 2", loopback[0].s0_seen.size()));
    end else begin
      jsh_check::expect_equal(s0, loopback[0].s0_seen[1], "CAL_S0 of the second run");
      start = jsh_cal_math::start_at(0, loopback[0].s0_seen[1], latency[0],
                                     band_model.cal.configure(band_model));
      read64(jsh_cal_regs::batch_block_lo(0), block);
      jsh_check::expect_equal(block & ((longint'(1) << BLOCK_W) - 1), start.block,
                              "first batch block of the second run");
    end
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    wait_runs(1, 21.5);
    check_abort_end(CAL_ABORT_HOST, 1);
    check_no_overflow();
    for (int m = 0; m < NUM_SLOTS; m++) wait_idle(m);
    check_tables_unchanged(0);
    check_quiet(0, 200.0);
    end_other();
    report();
  endtask
endclass

// Per-slot curve registers: reset values, every register its own, the removed per-band
// offsets and the holes around the curves, and the write lock of a run. Unaligned
// addresses are in cal_unaligned.
class jsh_test_cal_regs extends jsh_cal_abort_test;
  bit [31:0] written[NUM_BANDS][2][NUM_SLOTS];

  function new(string name = "cal_regs");
    super.new(name);
  endfunction

  function bit [15:0] curve(int band, int order, int slot);
    return (order == 0) ? jsh_cal_regs::curve_c1(band, slot) : jsh_cal_regs::curve_c3(band, slot);
  endfunction

  function string curve_name(int band, int order, int slot);
    return $sformatf("band %0d CAL_CURVE_C%0d[%0d]", band, (order == 0) ? 1 : 3, slot);
  endfunction

  // Distinct values, with both ends of the signed range on slots 0 and 13
  task write_all(int round);
    foreach (written[b, order, i]) begin
      if (i == 0) written[b][order][i] = (round == 0) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      else if (i == NUM_SLOTS - 1) written[b][order][i] = (round == 0) ? 32'h7FFF_FFFF : 32'h8000_0000;
      else written[b][order][i] = {8'(b), 8'(order), 8'(i), 8'(round)} ^ $urandom();
      env.bus.write_ok(curve(b, order, i), written[b][order][i]);
    end
  endtask

  task read_all(string when);
    foreach (written[b, order, i])
      expect_reg(curve(b, order, i), written[b][order][i], $sformatf("%s %s", curve_name(b, order, i), when));
  endtask

  task scenario_body();
    bit [15:0] block;
    start_all();
    records_off();

    // Reset values
    foreach (written[b, order, i]) begin
      written[b][order][i] = (order == 0) ? -32'sd62259 : 0;
      expect_reg(curve(b, order, i), written[b][order][i], $sformatf("%s at reset", curve_name(b, order, i)));
    end

    // Every register holds its own value
    write_all(0);
    read_all("after the first writes");
    write_all(1);
    read_all("after the second writes");

    // Removed per-band curves, holes and a band past the build
    for (int b = 0; b < 2; b++) begin
      expect_slverr(jsh_cal_regs::removed_c1(b), $sformatf("band %0d removed CAL_CURVE_C1", b));
      expect_slverr(jsh_cal_regs::removed_c3(b), $sformatf("band %0d removed CAL_CURVE_C3", b));
      block = WIN_CAL + jsh_cal_regs::CURVE_C1 + 16'(b) * jsh_cal_regs::CURVE_STRIDE;
      expect_slverr(block + 16'h038, $sformatf("band %0d hole after the C1 curves", b));
      expect_slverr(block + 16'h03C, $sformatf("band %0d hole before the C3 curves", b));
      expect_slverr(block + 16'h078, $sformatf("band %0d hole after the C3 curves", b));
      expect_slverr(block + 16'h07C, $sformatf("band %0d end of the curve block", b));
      if (b >= NUM_BANDS) begin
        expect_slverr(jsh_cal_regs::curve_c1(b, 0), "CAL_CURVE_C1[0] of a band past the build");
        expect_slverr(jsh_cal_regs::curve_c3(b, 13), "CAL_CURVE_C3[13] of a band past the build");
      end
    end
    expect_slverr(WIN_CAL + 16'h0200, "hole after the curve blocks");
    read_all("after the refused accesses");

    // A run of band 0 locks its own curves and leaves the other band's open
    cal_configure(0);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      written[0][0][i] = truth[0].c1[i];
      written[0][1][i] = truth[0].c3[i];
    end
    cal_start(0);
    wait_channels();
    foreach (written[b, order, i]) begin
      if (b == 0) begin
        expect_write_refused(curve(b, order, i), ~written[b][order][i], CMD_WRITE_LOCKED,
                             curve_name(b, order, i));
      end else begin
        written[b][order][i] = $urandom();
        env.bus.write_ok(curve(b, order, i), written[b][order][i]);
      end
    end
    read_all("during the run");
    env.bus.write_ok(jsh_cal_regs::cmd, 32'h2);
    end_abort(CAL_ABORT_HOST);
    check_abort_stops(0);

    // Open again once the run has ended
    write_all(2);
    read_all("after the run");
  endtask
endclass

// Unaligned addresses in the calibration window: the register slave ignores address
// bits 1:0, so a read or write reaches the aligned register and answers OKAY
class jsh_test_cal_unaligned extends jsh_cal_abort_test;
  function new(string name = "cal_unaligned");
    super.new(name);
  endfunction

  task scenario_body();
    start_all();
    records_off();
    env.bus.write_ok(jsh_cal_regs::curve_c1(0, 5), 32'h1234_5678);
    env.bus.write_ok(jsh_cal_regs::curve_c3(0, 9), 32'h8765_4321);
    env.bus.write_ok(jsh_cal_regs::latency(0), 32'd17);
    expect_reg(jsh_cal_regs::curve_c1(0, 5) + 16'd2, 32'h1234_5678, "unaligned read of CAL_CURVE_C1[5]");
    expect_reg(jsh_cal_regs::curve_c3(0, 9) + 16'd1, 32'h8765_4321, "unaligned read of CAL_CURVE_C3[9]");
    expect_reg(jsh_cal_regs::latency(0) + 16'd2, 32'd17, "unaligned read of CAL_LATENCY");
    env.bus.write_ok(jsh_cal_regs::curve_c1(0, 5) + 16'd2, 32'h0BAD_F00D);
    env.bus.write_ok(jsh_cal_regs::curve_c3(0, 9) + 16'd3, 32'h7654_3210);
    env.bus.write_ok(jsh_cal_regs::latency(0) + 16'd1, 32'd23);
    expect_reg(jsh_cal_regs::curve_c1(0, 5), 32'h0BAD_F00D, "CAL_CURVE_C1[5] after an unaligned write");
    expect_reg(jsh_cal_regs::curve_c3(0, 9), 32'h7654_3210, "CAL_CURVE_C3[9] after an unaligned write");
    expect_reg(jsh_cal_regs::latency(0), 32'd23, "CAL_LATENCY after an unaligned write");
    expect_reg(jsh_cal_regs::curve_c1(0, 4), -32'sd62259, "CAL_CURVE_C1[4] untouched");
    expect_reg(jsh_cal_regs::curve_c1(0, 6), -32'sd62259, "CAL_CURVE_C1[6] untouched");
  endtask
endclass

// A host stop of one reserved channel of band 0 while band 1 runs on, with every record of
// both bands against the model: the aborted channels' records up to the blocks the design chose
class jsh_test_cal_abort_band extends jsh_cal_test;
  function new(string name = "cal_abort_band");
    super.new(name);
  endfunction

  function void setup();
    use_bands(NUM_BANDS, 20.0e6, 2);
  endfunction

  task scenario_body();
    longint unsigned index_before;
    longint unsigned block;
    longint unsigned highest;
    bit [31:0] state;
    bit [31:0] irq;
    int phase;
    int outcome;
    int ch;

    start_all();
    preload_tables(0);
    foreach (cfg.bands[b]) cal_configure(b);
    foreach (cfg.bands[b]) cal_start(b);
    for (int k = 0; k < 400; k++) begin
      env.bus.read_ok(chan_reg(base[0] + count - 1, REG_CH_STATE), state);
      if (state[1:0] == CH_ACTIVE) break;
      #(2us);
    end
    run_ms(2.0);

    // The model stays behind the abort's stop blocks while the polling waits
    pause_polling();
    index_before = env.model.bands[0].index_seen;
    env.writer_block(0, block);
    stop_at(base[0] + 3, block + 2);
    do begin
      #(5us);
      cal_status(0, phase, outcome);
    end while (phase != 0);
    env.writer_block(0, highest);
    for (int m = 0; m < count; m++) begin
      ch = base[0] + m;
      wait_idle(ch);
      if (m == 3) continue;
      env.bus.read_ok(chan_reg(ch, REG_CH_STATE), state);
      if (state[7:4] != STOP_CAL_ABORT)
        jsh_check::fail($sformatf("channel %0d stop reason %0d, expected calibration abort", ch,
                                  state[7:4]));
      read64(chan_reg(ch, REG_CH_BLOCK_LO), block);
      block = block & ((longint'(1) << BLOCK_W) - 1);
      if (block <= index_before / BLOCK_SAMPLES || block > highest + 1)
        jsh_check::fail($sformatf("channel %0d stopped at block %0d, outside %0d to %0d", ch, block,
                                  index_before / BLOCK_SAMPLES + 1, highest + 1));
      env.model.channels[ch].stop_at(block, STOP_CAL_ABORT);
    end
    check_end(0, CAL_ABORT_CHANNEL, 1, NUM_BANDS == 1);
    check_tables_unchanged(0);
    start_cal_polling();

    if (NUM_BANDS > 1) begin
      wait_runs(2'b10, 21.5);
      run_ms(0.3);
      pause_polling();
      settle_model();
      check_end(1, CAL_OUTCOME_DONE, 1, 0);
      check_tables(1, 0);
      irq_status(irq);
      if (!irq[IRQ_CAL_DONE] || !irq[IRQ_CAL_ABORT])
        jsh_check::fail($sformatf("IRQ_STATUS 0x%08h lacks CAL_DONE or CAL_ABORT", irq));
    end else begin
      run_ms(0.5);
      pause_polling();
      settle_model();
    end
    report();
  endtask
endclass

// A tracking dump whose epoch lies inside the last interval of an aborted run coasts, also
// when the next run of the band has started. The run times out 0.3 ms after its batch starts,
// and as soon as it reads idle one channel starts open loop at a block of its interval and
// the next run is started. The new run's S0 must keep the spacing past the old end.
class jsh_test_cal_coast_next extends jsh_cal_test;
  // A new run's S0 lies this far past the end of the last interval (Bias calibration, Tracking
  // channels during a run), so that no lane still has a dump of that interval to run
  localparam longint unsigned CAL_RUN_SPACING = 8192;
  int band = NUM_BANDS - 1;
  int channels[1] = '{NUM_CHANNELS - 1};
  longint unsigned start_block;
  longint unsigned old_s0;
  longint unsigned old_end;
  // First dump of each channel: epoch sample and coasted flag
  longint unsigned first_dump[1];
  bit first_coasted[1];
  bit first_seen[1];

  function new(string name = "cal_coast_next");
    super.new(name);
    // On the small build the channels past the batch are free for tracking
    if (NUM_BANDS == 1) count = 7;
  endfunction

  function void setup();
    use_bands(NUM_BANDS, 20.0e6, 2);
    foreach (first_seen[k]) first_seen[k] = 0;
  endfunction

  function void inspect(jsh_record record);
    foreach (channels[k]) begin
      if (record.rtype() != REC_DUMP || record.channel() != channels[k] || first_seen[k]) continue;
      first_dump[k] = record.words[2][47:0];
      first_coasted[k] = record.words[0][40+REC_FLAG_COASTED];
      first_seen[k] = 1;
      $display("%t: channel %0d first dump read, sample %0d, coasted %0d", $time, channels[k],
               first_dump[k], first_coasted[k]);
    end
  endfunction

  // Open loop at the staged block, at chip 510, so that the first dump comes a chip later
  task start_tracker(int k);
    stage_cfg(band, 5, MODE_OPEN, 0, 16'h8000, 0, 510);
    env.stage_block(start_block);
    env.command_ok(OP_START, channels[k]);
    $display("%t: channel %0d started at block %0d", $time, channels[k], start_block);
  endtask

  task scenario_body();
    longint unsigned index_before;
    longint unsigned new_s0;
    int phase;
    int outcome;

    start_all();
    cal_configure(band, 100_000);
    cal_start(band);
    wait_channels(band);
    pause_polling();
    index_before = env.model.bands[band].index_seen;
    do begin
      #(1us);
      cal_status(band, phase, outcome);
    end while (phase != 0);
    if (outcome != CAL_ABORT_TIMEOUT)
      jsh_check::fail($sformatf("first run ended with outcome %0d, expected timeout", outcome));
    adopt_abort_stops(band, index_before);
    check_end(band, CAL_ABORT_TIMEOUT);
    read64(jsh_cal_regs::s0_lo(band), old_s0);
    read64(jsh_cal_regs::end_lo(band), old_end);
    start_block = (old_end - 80) / BLOCK_SAMPLES;
    $display("%t: first run idle, CAL_S0 %0d, CAL_END %0d", $time, old_s0, old_end);

    // The case as found, then the next run with the reset timeout
    start_tracker(0);
    env.bus.write_ok(jsh_cal_regs::timeout(band), 8_325_000);
    cal_start(band);
    $display("%t: second run accepted", $time);
    do begin
      #(200ns);
      cal_status(band, phase, outcome);
    end while (phase == 1);
    read64(jsh_cal_regs::s0_lo(band), new_s0);
    $display("%t: second run at phase %0d with CAL_S0 %0d", $time, phase, new_s0);
    if (new_s0 == old_s0) jsh_check::fail("CAL_S0 still holds the first run's S0");
    if (new_s0 < old_end + CAL_RUN_SPACING)
      jsh_check::fail($sformatf("new S0 %0d is not %0d samples past the last end %0d", new_s0,
                                CAL_RUN_SPACING, old_end));
    start_cal_polling();

    while (!first_seen[0]) run_ms(0.05);
    host_abort(band);
    check_end(band, CAL_ABORT_HOST);
    settle_model();

    // Independent of the model: each first dump lies after S0 and began before the end
    foreach (channels[k]) begin
      if (first_dump[k] <= old_s0 || start_block * BLOCK_SAMPLES >= old_end)
        jsh_check::fail($sformatf("channel %0d: first dump at %0d does not overlap [%0d, %0d)",
                                  channels[k], first_dump[k], old_s0, old_end));
      if (first_dump[k] >= new_s0)
        jsh_check::fail($sformatf("channel %0d: first dump at %0d is not before the new S0 %0d",
                                  channels[k], first_dump[k], new_s0));
      if (!first_coasted[k])
        jsh_check::fail($sformatf(
                        "channel %0d: dump at %0d inside the interval [%0d, %0d) is not coasted",
                        channels[k], first_dump[k], old_s0, old_end));
    end
    report();
  endtask
endclass

function automatic jsh_test jsh_make_cal_test(string name);
  case (name)
    "cal_run": begin
      jsh_test_cal_run test = new();
      return test;
    end
    "cal_exact": begin
      jsh_test_cal_run test = new("cal_exact", 2, 20.0e6, 0);
      return test;
    end
    "cal_width1": begin
      jsh_test_cal_run test = new("cal_width1", 1);
      return test;
    end
    "cal_width3": begin
      jsh_test_cal_run test = new("cal_width3", 3);
      return test;
    end
    "cal_width4": begin
      jsh_test_cal_run test = new("cal_width4", 4);
      return test;
    end
    "cal_batch40": begin
      jsh_test_cal_batch test = new();
      return test;
    end
    "cal_tracking": begin
      jsh_test_cal_tracking test = new();
      return test;
    end
    "cal_second_run": begin
      jsh_test_cal_second_run test = new();
      return test;
    end
    "cal_second_commit": begin
      jsh_test_cal_second_commit test = new();
      return test;
    end
    "cal_reset_start": begin
      jsh_test_cal_reset_start test = new();
      return test;
    end
    "cal_late_marker": begin
      jsh_test_cal_late_marker test = new();
      return test;
    end
    "cal_late_marker_next": begin
      jsh_test_cal_late_marker_next test = new();
      return test;
    end
    "cal_commit_busy": begin
      jsh_test_cal_commit_busy test = new();
      return test;
    end
    "cal_commit_late": begin
      jsh_test_cal_commit_late test = new();
      return test;
    end
    "cal_abort_band": begin
      jsh_test_cal_abort_band test = new();
      return test;
    end
    "cal_abort_channel": begin
      jsh_test_cal_abort_channel test = new();
      return test;
    end
    "cal_abort_timeout": begin
      jsh_test_cal_abort_timeout test = new();
      return test;
    end
    "cal_abort_adc_reset": begin
      jsh_test_cal_abort_adc_reset test = new();
      return test;
    end
    "cal_abort_overrun": begin
      jsh_test_cal_abort_overrun test = new();
      return test;
    end
    "cal_refused": begin
      jsh_test_cal_refused test = new();
      return test;
    end
    "cal_regs": begin
      jsh_test_cal_regs test = new();
      return test;
    end
    "cal_unaligned": begin
      jsh_test_cal_unaligned test = new();
      return test;
    end
    "cal_core_reset": begin
      jsh_test_cal_core_reset test = new();
      return test;
    end
    "cal_coast_next": begin
      jsh_test_cal_coast_next test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
