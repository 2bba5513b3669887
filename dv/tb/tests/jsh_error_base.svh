// Base of the error, limit and reset tests: register helpers, own polling and own final checks

virtual class jsh_error_test extends jsh_test;
  jsh_error_checker record_check;
  jsh_record last_taken[$];
  bit polling_on = 0;
  std::semaphore poll_lock;

  // What the final checks expect of each band
  bit expect_overrun[NUM_BANDS];
  longint expect_dropped[NUM_BANDS];

  function new(string name);
    super.new(name);
    poll_lock = new(1);
    foreach (expect_overrun[b]) begin
      expect_overrun[b] = 0;
      expect_dropped[b] = 0;
    end
  endfunction

  // Register helpers

  function bit [15:0] sched_reg(bit [15:0] offset);
    return WIN_SCHED + offset;
  endfunction

  function bit [15:0] chan_reg(int ch, bit [15:0] offset);
    return WIN_CHAN + 16'(ch) * CHAN_STRIDE + offset;
  endfunction

  task read(bit [15:0] addr, output bit [31:0] value);
    env.bus.read_ok(addr, value);
  endtask

  task expect_reg(bit [15:0] addr, bit [31:0] want, string what, bit [31:0] mask = '1);
    bit [31:0] value;
    env.bus.read_ok(addr, value);
    if (((value ^ want) & mask) != 0)
      jsh_check::fail($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", what, addr, value, want
                      ));
  endtask

  task index_now(int band, output longint unsigned index);
    bit [31:0] value;
    env.bus.read_ok(env.input_reg(band, REG_IN_INDEX_LO), value);
    index = longint'(value);
  endtask

  task tic_count(int band, output longint unsigned count);
    bit [31:0] value;
    env.bus.read_ok(env.tic_reg(band, REG_TIC_COUNT), value);
    count = longint'(value);
  endtask

  // Writer block when the index sits well inside a block, so that a command written at once
  // is judged against it; the writer may trail the index by a few samples. A delay of
  // BLANK_DELAY counts the blanker's line, which the ring sees the samples behind.
  task settled_writer(int band, output longint unsigned block, output longint unsigned index,
                      input int delay = 0);
    forever begin
      index_now(band, index);
      if ((index - delay) % BLOCK_SAMPLES >= 16 && (index - delay) % BLOCK_SAMPLES < 160) break;
      #(500ns);
    end
    block = (index - delay) / BLOCK_SAMPLES;
  endtask

  task stage_cfg(int band, int slot, int mode, int profile = 0, bit [15:0] half = 16'h8000,
                 bit [31:0] doppler = 0, int chip = 0);
    env.bus.write_ok(sched_reg(REG_CMD_CFG), {
                     half, 2'b0, 2'(mode), 2'b0, 2'(profile), 4'(slot), 3'b0, 1'(band)});
    env.bus.write_ok(sched_reg(REG_CMD_DOPPLER), doppler);
    env.bus.write_ok(sched_reg(REG_CMD_CODE_CORR), 0);
    env.bus.write_ok(sched_reg(REG_CMD_CODE_CHIP), 32'(chip));
    env.bus.write_ok(sched_reg(REG_CMD_CODE_FRAC), 0);
    env.bus.write_ok(sched_reg(REG_CMD_CARR_FRAC), 0);
  endtask

  // Command with the staged registers, and the result it must give
  task expect_command(bit [3:0] op, int ch, int code, string what);
    bit [31:0] result;
    env.command(op, ch, result);
    check_result(result, op, ch, code, what);
  endtask

  function void check_result(bit [31:0] result, bit [3:0] op, int ch, int code, string what);
    if (result[3:0] != 4'(code))
      jsh_check::fail($sformatf("%s: result %0d, expected %0d", what, result[3:0], code));
    if (result[7:4] != op || result[13:8] != 6'(ch))
      jsh_check::fail($sformatf("%s: CMD_RESULT 0x%08h names the wrong op or channel", what, result
                      ));
  endfunction

  task irq_status(output bit [31:0] value);
    env.bus.read_ok(REG_IRQ_STATUS, value);
  endtask

  task expect_irq(int bit_index, bit want, string what);
    bit [31:0] value;
    irq_status(value);
    if (value[bit_index] != want)
      jsh_check::fail($sformatf("%s: IRQ_STATUS bit %0d is %0d", what, bit_index, value[bit_index]));
  endtask

  task clear_irq(int bit_index);
    env.bus.write_ok(REG_IRQ_STATUS, 32'(1) << bit_index);
  endtask

  // A refused register write answers SLVERR, keeps the register and records the refusal
  task expect_write_refused(bit [15:0] addr, bit [31:0] data, int code, string what);
    bit [1:0] resp;
    bit [31:0] value;
    clear_irq(IRQ_CMD_REFUSED);
    env.bus.write(addr, data, resp);
    if (resp != 2'b10) jsh_check::fail($sformatf("%s: write answered %0d, expected SLVERR", what, resp));
    env.bus.read_ok(REG_REFUSAL, value);
    if (value[3:0] != 4'(code) || value[31:16] != addr)
      jsh_check::fail($sformatf("%s: REFUSAL 0x%08h, expected code %0d at 0x%04h", what, value, code,
                                addr));
    expect_irq(IRQ_CMD_REFUSED, 1, what);
    clear_irq(IRQ_CMD_REFUSED);
  endtask

  // Write back the value a register holds, which must be accepted
  task rewrite_ok(bit [15:0] addr);
    bit [31:0] value;
    env.bus.read_ok(addr, value);
    env.bus.write_ok(addr, value);
  endtask

  task expect_slverr(bit [15:0] addr, string what);
    bit [1:0] resp;
    bit [31:0] value;
    env.bus.read(addr, value, resp);
    if (resp != 2'b10 || value != 0)
      jsh_check::fail($sformatf("%s: read of 0x%04h answered %0d with 0x%08h", what, addr, resp, value
                      ));
    env.bus.write(addr, 32'h5A5A_A5A5, resp);
    if (resp != 2'b10) jsh_check::fail($sformatf("%s: write of 0x%04h answered %0d", what, addr, resp));
  endtask

  task wait_idle(int ch, int max_waits = 400);
    bit [31:0] value;
    for (int k = 0; k < max_waits; k++) begin
      env.bus.read_ok(chan_reg(ch, REG_CH_STATE), value);
      if (value[1:0] == CH_IDLE) return;
      #(1000ns);
    end
    jsh_check::fail($sformatf("channel %0d still not idle", ch));
  endtask

  // A start without a satellite behind it
  task start_plain(int ch, int band, int slot, longint unsigned block, int mode = MODE_OPEN,
                   int profile = 0);
    stage_cfg(band, slot, mode, profile);
    env.stage_block(block);
    env.command_ok(OP_START, ch);
  endtask

  task stop_at(int ch, longint unsigned block);
    env.stage_block(block);
    env.command_ok(OP_STOP, ch);
  endtask

  // Polling with drop accounting instead of the environment's own

  virtual function void inspect(jsh_record record);
  endfunction

  task poll_once();
    jsh_record taken[$];
    bit [31:0] index;
    poll_lock.get();
    env.ring.poll(taken);
    last_taken = taken;
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.bus.read_ok(env.input_reg(b, REG_IN_INDEX_LO), index);
    env.model.advance();
    foreach (taken[k]) begin
      inspect(taken[k]);
      record_check.take(taken[k]);
    end
    record_check.compare_all();
    poll_lock.put();
  endtask

  task start_checked_polling();
    polling_on = 1;
    fork
      begin
        while (polling_on) begin
          #(cfg.poll_ns * 1ns);
          if (polling_on) poll_once();
        end
      end
    join_none
  endtask

  // Returns once no poll is running, with polling off
  task pause_polling();
    polling_on = 0;
    poll_lock.get();
    poll_lock.put();
  endtask

  task run_ms(real ms);
    longint unsigned samples;
    samples = longint'(ms * 1.0e-3 * cfg.bands[0].rate_hz);
    samples += env.monitor[0].count;
    while (env.monitor[0].count < samples) #(1000ns);
  endtask

  // A band's channels that the design stopped on its own: the model stops them at the block
  // the design gave, which must lie in the window the scheduler allows. Lanes only take blocks
  // below the writer block, and the lag guard keeps a channel within 14 blocks of it, so the
  // stop block lies between the writer block before the break less 15 and the writer block now.
  task adopt_error_stops(int band, int reason, longint unsigned index_before);
    bit [31:0] state;
    bit [31:0] block_lo;
    bit [31:0] block_hi;
    longint unsigned block;
    longint unsigned writer_now;
    longint unsigned lowest;

    env.writer_block(band, writer_now);
    lowest = index_before / BLOCK_SAMPLES;
    lowest = (lowest > 15) ? lowest - 15 : 0;
    foreach (env.model.channels[c]) begin
      if (!env.model.channels[c].running || int'(env.model.channels[c].band) != band) continue;
      wait_idle(c);
      env.bus.read_ok(chan_reg(c, REG_CH_STATE), state);
      if (state[7:4] != 4'(reason))
        jsh_check::fail($sformatf("channel %0d stopped with reason %0d, expected %0d", c, state[7:4],
                                  reason));
      env.bus.read_ok(chan_reg(c, REG_CH_BLOCK_LO), block_lo);
      env.bus.read_ok(chan_reg(c, REG_CH_BLOCK_HI), block_hi);
      block = {block_hi[7:0], block_lo};
      if (block < lowest || block > writer_now)
        jsh_check::fail($sformatf("channel %0d stopped at block %0d, outside blocks %0d to %0d", c,
                                  block, lowest, writer_now));
      env.model.channels[c].stop_at(block, reason);
    end
  endtask

  // Final checks: like the environment's, but with drops, overruns and generations allowed
  // where the test expects them
  task finish_checked();
    longint unsigned block[NUM_BANDS];
    longint unsigned final_index[NUM_BANDS];
    bit [31:0] value;
    bit [31:0] last_write;
    int waits;

    pause_polling();
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.writer_block(b, block[b]);
    foreach (env.model.channels[c]) begin
      if (env.model.channels[c].running && !env.model.channels[c].stop_pending)
        env.stop_channel(c, block[env.model.channels[c].band] + 2);
    end
    foreach (env.model.channels[c]) if (env.model.channels[c].runs.num() > 0) wait_idle(c);

    foreach (env.adc[b]) env.adc[b].enable = 0;
    #(4000ns);
    foreach (cfg.bands[b]) begin
      final_index[b] = 0;
      if (!cfg.bands[b].used) continue;
      index_now(b, final_index[b]);
      jsh_check::expect_equal(final_index[b], env.monitor[b].count, $sformatf(
                              "band %0d sample index", b));
      env.bus.read_ok(env.input_reg(b, REG_IN_STATUS), value);
      jsh_check::expect_equal(value[0], expect_overrun[b], $sformatf("band %0d overrun flag", b));
      jsh_check::expect_equal(value[15:8], env.model.bands[b].tbgen, $sformatf(
                              "band %0d generation", b));
      env.bus.read_ok(env.input_reg(b, REG_IN_DROPPED), value);
      if (expect_dropped[b] >= 0)
        jsh_check::expect_equal(value, expect_dropped[b], $sformatf("band %0d dropped samples", b));
      else if (value == 0) jsh_check::fail($sformatf("band %0d counted no dropped sample", b));
    end

    last_write = '1;
    waits = 0;
    forever begin
      poll_once();
      env.bus.read_ok(WIN_MEAS + REG_RING_WR, value);
      if (value == last_write || ++waits > 100) break;
      last_write = value;
      #(2000ns);
    end

    env.bus.read_ok(WIN_MEAS + REG_REC_DROPPED, value);
    record_check.final_check(final_index, longint'(value));
    env.check_memory();
    env.bus.read_ok(WIN_MEAS + REG_REC_STATUS, value);
    jsh_check::expect_equal(value[0], 0, "record writer stopped");
    $display("ring: %0d records, %0d words; register accesses: %0d; core cycles: %0d",
             env.ring.records, env.ring.words, env.bus.accesses, env.core_vif.cycles);
    env.sample_notch();
  endtask

  // Reset values of the registers, per the interface specification
  task check_reset_values(bit after_configure);
    bit [31:0] band_khz;
    expect_reg(REG_REFUSAL, 0, "REFUSAL");
    expect_reg(REG_SCRATCH, 0, "SCRATCH");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    for (int b = 0; b < NUM_BANDS; b++) begin
      expect_reg(env.input_reg(b, REG_IN_STATUS), 0, "IN_STATUS");
      expect_reg(env.input_reg(b, REG_IN_DROPPED), 0, "IN_DROPPED");
      expect_reg(env.input_reg(b, REG_IN_AGC_WINDOW), 65536, "IN_AGC_WINDOW");
      expect_reg(env.nco_reg(b, REG_NCO_BIAS_STATUS), 0, "NCO_BIAS_STATUS");
      for (int i = 0; i < NUM_SLOTS; i++) begin
        expect_reg(env.nco_reg(b, REG_NCO_CODE_BIAS0 + 16'(4 * i)), 0, "NCO_CODE_BIAS");
        expect_reg(env.nco_reg(b, REG_NCO_CARR_BIAS0 + 16'(4 * i)), 0, "NCO_CARR_BIAS");
        expect_reg(env.nco_reg(b, REG_NCO_CODE_BIAS_ACT0 + 16'(4 * i)), 0, "NCO_CODE_ACT");
        expect_reg(env.nco_reg(b, REG_NCO_CARR_BIAS_ACT0 + 16'(4 * i)), 0, "NCO_CARR_ACT");
      end
      expect_reg(env.tic_reg(b, REG_TIC_PERIOD), 0, "TIC_PERIOD");
      expect_reg(env.tic_reg(b, REG_TIC_BASE_LO), 0, "TIC_BASE_LO");
      expect_reg(env.tic_reg(b, REG_TIC_COUNT), 0, "TIC_COUNT");
      expect_reg(env.tic_reg(b, REG_TIC_CTRL), 0, "TIC_CTRL");
      if (!after_configure) begin
        expect_reg(env.input_reg(b, REG_IN_CTRL), 32'h1, "IN_CTRL");
        expect_reg(env.input_reg(b, REG_IN_INDEX_LO), 0, "IN_INDEX_LO");
        expect_reg(env.nco_reg(b, REG_NCO_BASE), 0, "NCO_BASE");
        expect_reg(env.nco_reg(b, REG_NCO_FIRST_SLOT), 32'h19, "NCO_FIRST_SLOT");
        expect_reg(env.nco_reg(b, REG_NCO_CHIP_RATE), 0, "NCO_CHIP_RATE");
        expect_reg(env.nco_reg(b, REG_NCO_RATIO0), 0, "NCO_RATIO0");
        expect_reg(sched_reg(REG_BAND_KHZ0 + 16'(4 * b)), 20000, "BAND_KHZ");
      end
    end
    expect_reg(sched_reg(REG_CMD_RESULT), 0, "CMD_RESULT");
    expect_reg(sched_reg(REG_ACTIVE_LO), 0, "ACTIVE_LO");
    expect_reg(sched_reg(REG_ACTIVE_HI), 0, "ACTIVE_HI");
    expect_reg(sched_reg(REG_LOAD_KHZ), 0, "LOAD_KHZ");
    expect_reg(sched_reg(REG_MAX_LAG), 0, "MAX_LAG");
    expect_reg(sched_reg(REG_CORE_KHZ), 333000, "CORE_KHZ");
    expect_reg(sched_reg(REG_UPDATE_DELAY), 2, "UPDATE_DELAY");
    expect_reg(WIN_LOOP + REG_LOOP_CN0_LOST, 32'h1E00_1A00, "CN0_LOST");
    expect_reg(WIN_LOOP + REG_LOOP_LOST_MS, 500, "LOST_MS");
    expect_reg(WIN_LOOP + REG_LOOP_PLOCK, 32'h1B00_1B00, "PLOCK");
    expect_reg(WIN_LOOP + REG_LOOP_FLOCK, 32'h1000_0800, "FLOCK");
    expect_reg(WIN_MEAS + REG_RING_WR, 0, "RING_WR");
    expect_reg(WIN_MEAS + REG_RING_RD, 0, "RING_RD");
    expect_reg(WIN_MEAS + REG_RING_THRESHOLD, 0, "RING_THRESHOLD");
    expect_reg(WIN_MEAS + REG_REC_DROPPED, 0, "REC_DROPPED");
    expect_reg(WIN_MEAS + REG_REC_STATUS, 0, "REC_STATUS");
    if (!after_configure) begin
      expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
      expect_reg(WIN_MEAS + REG_MEAS_CTRL, 0, "MEAS_CTRL");
      expect_reg(WIN_MEAS + REG_RING_SIZE, 0, "RING_SIZE");
      expect_reg(WIN_MEAS + REG_RING_BASE_LO, 0, "RING_BASE_LO");
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_reg(chan_reg(c, REG_CH_STATE), 0, $sformatf("CH_STATE of channel %0d", c));
      expect_reg(WIN_LOOP + REG_LOOP_CH0 + 16'(c) * LOOP_CH_STRIDE, 0, $sformatf(
                 "LOOP_CH_STATE of channel %0d", c));
    end
  endtask

  // The environment's body with the error record_check in place of the scoreboard's polling
  task start_tracking();
    load_profile();
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.enable_tic(b);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
  endtask

  // Error tests end the run themselves, because the environment's closing checks assume a run
  // without drops, overruns or resets
  virtual task body();
    record_check = new(env);
    scenario_body();
    finish_checked();
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask

  pure virtual task scenario_body();
endclass
