// Base of the calibration tests: loopback set-up, runs, their events in the model and the checks

virtual class jsh_cal_test extends jsh_error_test;
  jsh_cal_truth truth[NUM_BANDS];
  jsh_cal_loopback loopback[NUM_BANDS];
  int latency[NUM_BANDS];
  real cn0_dbhz = 80.0;
  int count = 14;
  int epochs = 20;
  int base[NUM_BANDS];
  // From the truth file, the spacing that the curves were fitted for
  bit [15:0] half_spacing = 16'd1638;
  // Feed the markers to the model, so that it runs the calibration channels
  bit modelled = 1;

  // Stop records of reserved channels, oldest first, until the model has closed the window
  longint unsigned stop_samples[NUM_CHANNELS][$];
  int stop_reasons[NUM_CHANNELS][$];

  // Per run
  bit block_checked[NUM_BANDS];
  bit [31:0] commit_before[NUM_BANDS];
  longint unsigned pending_commit[NUM_BANDS];
  bit commit_pending[NUM_BANDS];
  real worst_ns[NUM_BANDS];
  real worst_cycles[NUM_BANDS];

  function new(string name);
    super.new(name);
    foreach (base[b]) begin
      base[b] = 14 * b;
      latency[b] = 0;
      commit_before[b] = 0;
      commit_pending[b] = 0;
      worst_ns[b] = 0.0;
      worst_cycles[b] = 0.0;
    end
    cfg.tic_ms = 1.0;
    cfg.signal_ms = 21.0;
    cfg.watchdog_cycles = 12_000_000;
  endfunction

  // Bands, rates and widths of the test; the truth files come from the make target
  function void use_bands(int bands, real rate_hz, int width);
    string key;
    string path;
    for (int b = 0; b < NUM_BANDS; b++) begin
      cfg.bands[b].used = (b < bands);
      cfg.bands[b].rate_hz = rate_hz;
      cfg.bands[b].width = width;
      if (b >= bands) continue;
      key = $sformatf("CAL_TRUTH%0d=%%s", b);
      if (!$value$plusargs(key, path)) begin
        jsh_check::fail($sformatf("no +CAL_TRUTH%0d: run the test through its make target", b));
        continue;
      end
      truth[b] = new();
      if (!truth[b].load(path)) continue;
      if (truth[b].rate_hz != rate_hz || truth[b].width != width || truth[b].cn0_dbhz != cn0_dbhz ||
          truth[b].count != count || truth[b].epochs != epochs)
        jsh_check::fail($sformatf("truth %s is for %.0f S/s, %0d bits, %.1f dB-Hz, %0d slots a batch and %0d epochs",
                                  path, truth[b].rate_hz, truth[b].width, truth[b].cn0_dbhz,
                                  truth[b].count, truth[b].epochs));
      half_spacing = 16'(truth[b].half_spacing);
      // Latencies from 9 to 40 samples, one per seed and band
      latency[b] = 9 + int'($urandom_range(31));
      loopback[b] = new(b, truth[b], latency[b], rate_hz, cn0_dbhz);
      cfg.bands[b].loopback = loopback[b];
      cfg.bands[b].quantizer_scale = loopback[b].level(count);
    end
  endfunction

  task read64(bit [15:0] addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    env.bus.read_ok(addr, low);
    env.bus.read_ok(addr + 4, high);
    value = {high, low};
  endtask

  task cal_configure(int band, int timeout_cycles = 0);
    env.bus.write_ok(jsh_cal_regs::channels(band), {half_spacing, 4'b0, 4'(count), 2'b0,
                                                    6'(base[band])});
    env.bus.write_ok(jsh_cal_regs::window(band), 32'(epochs));
    for (int i = 0; i < NUM_SLOTS; i++) begin
      env.bus.write_ok(jsh_cal_regs::curve_c1(band, i), 32'(truth[band].c1[i]));
      env.bus.write_ok(jsh_cal_regs::curve_c3(band, i), 32'(truth[band].c3[i]));
    end
    env.bus.write_ok(jsh_cal_regs::latency(band), 32'(latency[band]));
    if (timeout_cycles > 0) env.bus.write_ok(jsh_cal_regs::timeout(band), 32'(timeout_cycles));
  endtask

  // A CAL_CMD start, answered OK or refused with a code
  task cal_start(int band, int code = CMD_OK);
    bit [1:0] resp;
    bit [31:0] value;
    jsh_band_model band_model = env.model.bands[band];
    loopback[band].set_slot_table(band_model.cal.configure(band_model));
    loopback[band].model = modelled ? env.model : null;
    block_checked[band] = 0;
    env.bus.read_ok(jsh_cal_regs::commit_tic(band), commit_before[band]);
    commit_pending[band] = 0;
    if (code == CMD_OK) begin
      env.bus.write(jsh_cal_regs::cmd, {27'b0, 1'(band), 2'b0, 2'd1}, resp);
      if (resp != 2'b00) begin
        env.bus.read_ok(REG_REFUSAL, value);
        jsh_check::fail($sformatf("band %0d CAL_CMD start answered %0d, REFUSAL 0x%08h", band, resp,
                                  value));
      end
    end else begin
      expect_write_refused(jsh_cal_regs::cmd, {27'b0, 1'(band), 2'b0, 2'd1}, code, $sformatf(
                           "band %0d CAL_CMD start", band));
    end
  endtask

  task cal_status(int band, output int phase, output int outcome);
    bit [31:0] value;
    env.bus.read_ok(jsh_cal_regs::status(band), value);
    phase = int'(value[2:0]);
    outcome = int'(value[7:4]);
  endtask

  function void collect_stops(jsh_record taken[$]);
    int ch;
    foreach (taken[k]) begin
      if (taken[k].rtype() != REC_STATUS || taken[k].words.size() < 2) continue;
      if (taken[k].words[0][40+REC_FLAG_START]) continue;
      ch = taken[k].channel();
      if (ch >= NUM_CHANNELS) continue;
      stop_samples[ch].push_back(taken[k].words[1][47:0]);
      stop_reasons[ch].push_back(int'(taken[k].words[1][63:60]));
    end
  endfunction

  // Events of the sequencer that the model takes from the design: stops, later batches, commit.
  // A later batch restarts the channels a few cycles after they went idle, far inside one
  // poll, so with status records on the stop block comes from the channel's stop record.
  task cal_events(int band);
    jsh_cal_run run = env.model.bands[band].cal;
    jsh_channel_model channel;
    bit [31:0] state;
    bit [31:0] value;
    longint unsigned block;
    longint unsigned lowest;
    longint unsigned highest;
    int reason;
    int ch;
    bit stopped;

    if (!run.running) return;
    env.bus.read_ok(jsh_cal_regs::commit_tic(band), value);
    if (value != commit_before[band] && !run.committed && !commit_pending[band]) begin
      pending_commit[band] = longint'(value);
      commit_pending[band] = 1;
    end

    stopped = 1;
    for (int m = 0; m < run.batch_size; m++) begin
      ch = run.base + m;
      channel = env.model.channels[ch];
      if (!channel.running || channel.stop_pending) continue;
      stopped = 0;
      if (channel.cal_window == null || !channel.cal_window.closed) continue;
      if (cfg.status_records) begin
        // Stop records of an earlier run of the channel
        while (stop_samples[ch].size() > 0 && stop_samples[ch][0] < channel.start_sample) begin
          void'(stop_samples[ch].pop_front());
          void'(stop_reasons[ch].pop_front());
        end
        if (stop_samples[ch].size() == 0) continue;
        block = stop_samples[ch].pop_front() >> BLOCK_SHIFT;
        reason = stop_reasons[ch].pop_front();
      end else begin
        env.bus.read_ok(chan_reg(ch, REG_CH_STATE), state);
        if (state[1:0] == CH_ACTIVE || state[15:8] != channel.gen) continue;
        read64(chan_reg(ch, REG_CH_BLOCK_LO), block);
        block = block & ((longint'(1) << BLOCK_W) - 1);
        reason = int'(state[7:4]);
      end
      // After the closing dump, and at most one block past the writer now
      lowest = (channel.cal_window.close_sample >> BLOCK_SHIFT) + 1;
      env.writer_block(band, highest);
      highest++;
      if (block < lowest || block > highest)
        jsh_check::fail($sformatf("calibration channel %0d stopped at block %0d, outside %0d to %0d",
                                  ch, block, lowest, highest));
      if (reason != STOP_CAL_DONE)
        jsh_check::fail($sformatf("calibration channel %0d stopped with reason %0d", ch, reason));
      channel.stop_at(block, STOP_CAL_DONE);
    end

    // The first batch's block once its channels run, and a later batch from the batch field of
    // CAL_STATUS
    if (!block_checked[band]) begin
      env.bus.read_ok(jsh_cal_regs::status(band), value);
      if (value[2:0] == 2 && int'(value[11:8]) == run.batch) begin
        check_batch_block(band);
        block_checked[band] = 1;
      end
    end
    if (stopped && run.batch_solved() && run.batch + 1 < run.batches()) begin
      env.bus.read_ok(jsh_cal_regs::status(band), value);
      if (int'(value[11:8]) > run.batch) begin
        env.model.cal_next_batch(band);
        check_batch_block(band);
      end
    end
  endtask

  task check_batch_block(int band);
    jsh_cal_run run = env.model.bands[band].cal;
    longint unsigned block;
    read64(jsh_cal_regs::batch_block_lo(band), block);
    jsh_check::expect_equal(block & ((longint'(1) << BLOCK_W) - 1), run.starts[$].block, $sformatf(
                            "band %0d CAL_BATCH_BLOCK of batch %0d", band, run.batch));
  endtask

  // The model runs up to a pending commit's TIC, takes the commit and then runs on
  function void advance_model();
    jsh_cal_run run;
    longint unsigned limit;
    longint unsigned tic_at;
    foreach (cfg.bands[b]) begin
      if (!cfg.bands[b].used || !commit_pending[b]) continue;
      run = env.model.bands[b].cal;
      tic_at = env.model.bands[b].tic_sample(pending_commit[b]);
      limit = (env.model.bands[b].index_seen / BLOCK_SAMPLES) * BLOCK_SAMPLES;
      if (limit > tic_at) limit = tic_at;
      foreach (env.model.channels[c])
        if (env.model.channels[c].running && int'(env.model.channels[c].band) == b)
          env.model.channels[c].run_to(limit);
      if (!run.all_solved()) begin
        if (limit == tic_at)
          jsh_check::fail($sformatf("band %0d committed for TIC %0d with slots 0x%04h solved", b,
                                    pending_commit[b], run.solved_mask()));
        continue;
      end
      env.model.cal_commit(b, pending_commit[b]);
      commit_pending[b] = 0;
    end
    env.model.advance();
  endfunction

  task cal_poll_once();
    jsh_record taken[$];
    bit [31:0] index;
    poll_lock.get();
    env.ring.poll(taken);
    last_taken = taken;
    collect_stops(taken);
    foreach (cfg.bands[b]) if (cfg.bands[b].used && modelled) cal_events(b);
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.bus.read_ok(env.input_reg(b, REG_IN_INDEX_LO), index);
    advance_model();
    foreach (taken[k]) begin
      inspect(taken[k]);
      record_check.take(taken[k]);
    end
    record_check.compare_all();
    poll_lock.put();
  endtask

  task start_cal_polling();
    polling_on = 1;
    fork
      begin
        while (polling_on) begin
          #(cfg.poll_ns * 1ns);
          if (polling_on) cal_poll_once();
        end
      end
    join_none
  endtask

  task start_all(bit with_polling = 1);
    load_profile();
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.enable_tic(b);
    if (with_polling) start_cal_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
  endtask

  // Waits until every named band's run is back at idle, or fails after the given signal
  task wait_runs(bit [NUM_BANDS-1:0] bands, real max_ms);
    longint unsigned limit;
    int phase;
    int outcome;
    bit busy;
    limit = env.monitor[0].count + longint'(max_ms * 1.0e-3 * cfg.bands[0].rate_hz);
    do begin
      #(20us);
      busy = 0;
      foreach (cfg.bands[b]) begin
        if (!bands[b]) continue;
        cal_status(b, phase, outcome);
        if (phase != 0 || outcome == CAL_OUTCOME_NONE) busy = 1;
      end
    end while (busy && env.monitor[0].count < limit);
    if (busy) jsh_check::fail($sformatf("calibration still running after %.1f ms of signal", max_ms));
  endtask

  // Until the band's last reserved channel runs
  task wait_channels(int band = 0);
    bit [31:0] state;
    for (int k = 0; k < 400; k++) begin
      env.bus.read_ok(chan_reg(base[band] + count - 1, REG_CH_STATE), state);
      if (state[1:0] == CH_ACTIVE) return;
      #(2us);
    end
    jsh_check::fail("reserved channels never started");
  endtask

  // The ADC agent shows the loopback each DAC sample when it drives the next one, so the last
  // sample before a pause of the strobe is shown here
  task adc_pause(int band);
    env.adc[band].enable = 0;
    @(posedge env.adc_vif[band].clk);
    if (env.adc_vif[band].valid === 1'b1 && env.adc[band].driven > 0)
      loopback[band].observe(env.adc[band].driven - 1 - loopback[band].index_offset,
                             int'($signed(env.adc_vif[band].dac_i)),
                             int'($signed(env.adc_vif[band].dac_q)));
  endtask

  // A host abort of a modelled run. The model stays behind the stop blocks while the run
  // ends and then takes them from the channels.
  task host_abort(int band);
    longint unsigned index_before;
    int phase;
    int outcome;
    pause_polling();
    index_before = env.model.bands[band].index_seen;
    env.bus.write_ok(jsh_cal_regs::cmd, {27'b0, 1'(band), 2'b0, 2'd2});
    do begin
      #(5us);
      cal_status(band, phase, outcome);
    end while (phase != 0);
    adopt_abort_stops(band, index_before);
    start_cal_polling();
  endtask

  // Stops of an aborted run's channels, which must lie past the index the model had reached
  // and at most one block past the writer
  task adopt_abort_stops(int band, longint unsigned index_before);
    jsh_cal_run run = env.model.bands[band].cal;
    jsh_channel_model channel;
    longint unsigned block;
    longint unsigned highest;
    bit [31:0] state;
    int ch;
    env.writer_block(band, highest);
    for (int m = 0; m < run.batch_size; m++) begin
      ch = run.base + m;
      channel = env.model.channels[ch];
      wait_idle(ch);
      if (!channel.running || channel.stop_pending) continue;
      env.bus.read_ok(chan_reg(ch, REG_CH_STATE), state);
      read64(chan_reg(ch, REG_CH_BLOCK_LO), block);
      block = block & ((longint'(1) << BLOCK_W) - 1);
      if (state[7:4] != STOP_CAL_ABORT || state[15:8] != channel.gen)
        jsh_check::fail($sformatf("channel %0d stop reason %0d generation %0d, expected calibration abort of generation %0d",
                                  ch, state[7:4], state[15:8], channel.gen));
      if (block <= index_before / BLOCK_SAMPLES || block > highest + 1)
        jsh_check::fail($sformatf("channel %0d stopped at block %0d, outside %0d to %0d", ch, block,
                                  index_before / BLOCK_SAMPLES + 1, highest + 1));
      channel.stop_at(block, STOP_CAL_ABORT);
    end
  endtask

  // Outcome, interrupts, markers and interval end of a finished run
  task check_end(int band, int outcome_want, bit s1_expected = 1, bit check_irq = 1);
    int phase;
    int outcome;
    bit [31:0] irq;
    longint unsigned value;
    cal_status(band, phase, outcome);
    if (outcome != outcome_want)
      jsh_check::fail($sformatf("band %0d outcome %0d, expected %0d", band, outcome, outcome_want));
    irq_status(irq);
    if (check_irq && irq[IRQ_CAL_DONE] != (outcome_want == CAL_OUTCOME_DONE) ||
        check_irq && irq[IRQ_CAL_ABORT] != (outcome_want != CAL_OUTCOME_DONE))
      jsh_check::fail($sformatf("band %0d run ended with CAL_DONE %0d and CAL_ABORT %0d", band,
                                irq[IRQ_CAL_DONE], irq[IRQ_CAL_ABORT]));
    if (loopback[band].running)
      jsh_check::fail($sformatf("band %0d generator still drives the DAC after the run", band));
    if (loopback[band].s0_seen.size() > 0) begin
      read64(jsh_cal_regs::s0_lo(band), value);
      jsh_check::expect_equal(value, loopback[band].s0_seen[$], $sformatf("band %0d CAL_S0", band));
    end
    if (s1_expected) begin
      if (loopback[band].s1_seen.size() == 0) begin
        jsh_check::fail($sformatf("band %0d run ended without a last DAC sample", band));
      end else begin
        read64(jsh_cal_regs::s1_lo(band), value);
        jsh_check::expect_equal(value, loopback[band].s1_seen[$], $sformatf("band %0d CAL_S1", band));
        read64(jsh_cal_regs::end_lo(band), value);
        jsh_check::expect_equal(value, loopback[band].s1_seen[$] + latency[band] + 1, $sformatf(
                                "band %0d CAL_END", band));
      end
    end
  endtask

  // Committed and staged tables against the model's solve, then against the truth, where the
  // residual limits apply only when judged
  task check_tables(int band, bit judge = 1);
    jsh_cal_run run = env.model.bands[band].cal;
    bit [31:0] code;
    bit [31:0] carr;
    bit [31:0] staged_code;
    bit [31:0] staged_carr;
    real ns_per_chip;
    real code_ns;
    real carr_cycles;
    string line;

    ns_per_chip = 1.0e9 * 4294967296.0 / (real'(env.model.bands[band].chip_rate) *
                                          cfg.bands[band].rate_hz);
    if (!run.committed) jsh_check::fail($sformatf("band %0d: the model saw no commit", band));
    for (int i = 0; i < NUM_SLOTS; i++) begin
      env.bus.read_ok(env.nco_reg(band, REG_NCO_CODE_BIAS_ACT0 + 16'(4 * i)), code);
      env.bus.read_ok(env.nco_reg(band, REG_NCO_CARR_BIAS_ACT0 + 16'(4 * i)), carr);
      env.bus.read_ok(env.nco_reg(band, REG_NCO_CODE_BIAS0 + 16'(4 * i)), staged_code);
      env.bus.read_ok(env.nco_reg(band, REG_NCO_CARR_BIAS0 + 16'(4 * i)), staged_carr);
      jsh_check::expect_equal(code[15:0], run.code_bias[i], $sformatf(
                              "band %0d slot %0d committed code bias", band, i));
      jsh_check::expect_equal(carr[15:0], run.carr_bias[i], $sformatf(
                              "band %0d slot %0d committed carrier bias", band, i));
      jsh_check::expect_equal(staged_code[15:0], run.code_bias[i], $sformatf(
                              "band %0d slot %0d staged code bias", band, i));
      jsh_check::expect_equal(staged_carr[15:0], run.carr_bias[i], $sformatf(
                              "band %0d slot %0d staged carrier bias", band, i));

      // The table holds minus the delay in 2^-16 chip and the phase that the delay turns
      code_ns = -(real'($signed(code[15:0])) + truth[band].code_truth[i]) / 65536.0 * ns_per_chip;
      carr_cycles = (real'($signed(carr[15:0])) - truth[band].carr_truth[i]) / 65536.0;
      carr_cycles -= $floor(carr_cycles + 0.5);
      line = $sformatf(
          "band %0d slot %2d: delay %6.3f ns, solved %7.3f ns, residual %6.3f ns (expected %6.3f), carrier residual %8.5f cycle (expected %8.5f)",
          band, i, truth[band].delay_ns[i],
          -real'($signed(code[15:0])) / 65536.0 * ns_per_chip, code_ns,
          truth[band].expected_ns[i], carr_cycles, truth[band].expected_cycles[i]);
      $display("%s", line);
      if ((code_ns < 0 ? -code_ns : code_ns) > worst_ns[band])
        worst_ns[band] = (code_ns < 0) ? -code_ns : code_ns;
      if ((carr_cycles < 0 ? -carr_cycles : carr_cycles) > worst_cycles[band])
        worst_cycles[band] = (carr_cycles < 0) ? -carr_cycles : carr_cycles;
    end
    $display("band %0d worst code residual %.3f ns, worst carrier residual %.5f cycle (worst curve fit %.3f ns)",
             band, worst_ns[band], worst_cycles[band], truth[band].worst_fit_ns());
    // Limits of the bias calibration chapter, on every slot
    if (!judge) return;
    if (worst_ns[band] > 1.0)
      jsh_check::fail($sformatf("band %0d code residual %.3f ns exceeds 1 ns", band, worst_ns[band]));
    if (worst_cycles[band] > 0.01)
      jsh_check::fail($sformatf("band %0d carrier residual %.5f cycle exceeds 0.01 cycle", band,
                                worst_cycles[band]));
  endtask

  // Tables written by the host before a run, for runs that must leave them alone
  task preload_tables(int band);
    longint unsigned tic;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      env.bus.write_ok(env.nco_reg(band, REG_NCO_CODE_BIAS0 + 16'(4 * i)), 32'($urandom_range(65535)));
      env.bus.write_ok(env.nco_reg(band, REG_NCO_CARR_BIAS0 + 16'(4 * i)), 32'($urandom_range(65535)));
    end
    tic_count(band, tic);
    env.bus.write_ok(env.nco_reg(band, REG_NCO_COMMIT), 32'(tic + 1));
    // The next commit may only come once TIC T + 1 has passed
    do begin
      #(20us);
      tic_count(band, tic);
    end while (tic <= longint'(env.model.bands[band].tables[$].first_tic) + 1);
    clear_irq(IRQ_BIAS_COMMITTED);
  endtask

  task check_tables_unchanged(int band);
    jsh_band_model band_model = env.model.bands[band];
    jsh_bias_table newest = band_model.tables[$];
    for (int i = 0; i < NUM_SLOTS; i++) begin
      expect_reg(env.nco_reg(band, REG_NCO_CODE_BIAS_ACT0 + 16'(4 * i)), 32'($signed(
                 newest.code_bias[i])), $sformatf("band %0d slot %0d committed code bias", band, i),
                 32'hFFFF);
      expect_reg(env.nco_reg(band, REG_NCO_CARR_BIAS_ACT0 + 16'(4 * i)), 32'($signed(
                 newest.carr_bias[i])), $sformatf("band %0d slot %0d committed carrier bias", band, i
                 ), 32'hFFFF);
      expect_reg(env.nco_reg(band, REG_NCO_CODE_BIAS0 + 16'(4 * i)), 32'(band_model.staged_code_bias[i]
                 ), $sformatf("band %0d slot %0d staged code bias", band, i), 32'hFFFF);
      expect_reg(env.nco_reg(band, REG_NCO_CARR_BIAS0 + 16'(4 * i)), 32'(band_model.staged_carr_bias[i]
                 ), $sformatf("band %0d slot %0d staged carrier bias", band, i), 32'hFFFF);
    end
    expect_reg(env.nco_reg(band, REG_NCO_BIAS_STATUS), 0, $sformatf(
               "band %0d commit pending after the run", band), 32'h1);
  endtask

  // Reserved channels after an aborted run: idle, and stopped by the abort unless named
  task check_abort_stops(int band, int host_stopped = -1);
    bit [31:0] state;
    for (int m = 0; m < count; m++) begin
      wait_idle(base[band] + m);
      env.bus.read_ok(chan_reg(base[band] + m, REG_CH_STATE), state);
      if (state[15:8] == 0) continue;
      if (base[band] + m == host_stopped) begin
        if (state[7:4] != STOP_HOST)
          jsh_check::fail($sformatf("channel %0d stop reason %0d, expected host", base[band] + m,
                                    state[7:4]));
      end else if (state[7:4] != STOP_CAL_ABORT) begin
        jsh_check::fail($sformatf("channel %0d stop reason %0d, expected calibration abort",
                                  base[band] + m, state[7:4]));
      end
    end
  endtask

  // The generator stays off for a while after a run
  task check_quiet(int band, real us);
    longint unsigned samples = loopback[band].dac_samples;
    int runs = loopback[band].s0_seen.size();
    #(us * 1us);
    if (loopback[band].running || loopback[band].s0_seen.size() != runs)
      jsh_check::fail($sformatf("band %0d generator ran again without a command", band));
    if (loopback[band].dac_samples != samples)
      jsh_check::fail($sformatf("band %0d DAC moved after the run", band));
  endtask

  // Reserved channels that the model holds: their stops, once every run has ended
  task settle_model();
    cal_poll_once();
    cal_poll_once();
  endtask

  // Test signal from S0 to S1 of every run, which must stay within 20 ms
  function void report();
    real signal_ms;
    foreach (cfg.bands[b]) begin
      if (!cfg.bands[b].used || truth[b] == null) continue;
      signal_ms = real'(loopback[b].sent) / cfg.bands[b].rate_hz * 1.0e3;
      $display("band %0d: %0d runs, %.3f ms of test signal from S0 to S1, %.2f ms of ADC samples", b,
               loopback[b].s0_seen.size(), signal_ms,
               real'(env.monitor[b].count) / cfg.bands[b].rate_hz * 1.0e3);
      if (signal_ms > 20.0)
        jsh_check::fail($sformatf("band %0d: %.3f ms of test signal, more than 20 ms", b, signal_ms));
    end
    foreach (cfg.bands[b]) begin
      if (!cfg.bands[b].used || truth[b] == null) continue;
      $display("loopback band %0d: latency %0d, %0d DAC samples checked, %0d mismatches", b,
               latency[b], loopback[b].dac_samples, loopback[b].dac_errors);
    end
  endfunction
endclass
