// Constrained-random runs: a drawn configuration, refusals against the rules and one fault

class jsh_test_constrained extends jsh_error_test;
  longint load_khz = 0;
  bit admitted[NUM_CHANNELS];
  bit updated[NUM_CHANNELS];
  int refusals_checked = 0;

  function new(string name = "constrained");
    super.new(name);
    foreach (admitted[c]) begin
      admitted[c] = 0;
      updated[c] = 0;
    end
  endfunction

  function void setup();
    if (!cfg.randomize()) jsh_check::fail("run configuration has no solution");
    // Room for the signal, the fault and the drain
    cfg.watchdog_cycles = longint'((cfg.signal_ms + 6.0) * 333.0e3) + 2_000_000;
    describe();
  endfunction

  function void describe();
    foreach (cfg.bands[b]) begin
      if (!cfg.bands[b].used) continue;
      $display(
          "band %0d: %0d kHz, %0d bits, encoding %0d, IF offset %0d kHz, first slot %0d, Doppler +-%0d kHz",
          b, cfg.bands[b].rate_khz, cfg.bands[b].width, cfg.bands[b].encoding,
          cfg.bands[b].if_offset_khz, cfg.bands[b].first_slot, cfg.bands[b].doppler_khz);
    end
    $display(
        "run: %0d channels (admission limit %0d), core %0d kHz, TIC %0d us, %.1f ms, dumps %0d, status %0d, ready %0d/%0d%%, response delay %0d, fault %s, sync minimum %0d, coherent %0d/%0d/%0d/%0d ms",
        cfg.plans.size(), cfg.admission_limit, cfg.core_khz, cfg.tic_us, cfg.signal_ms,
        cfg.dump_records, cfg.status_records, cfg.aw_ready_pct, cfg.w_ready_pct, cfg.b_delay_max,
        cfg.fault.name(), cfg.sync_minimum, cfg.coherent_ms[0], cfg.coherent_ms[1],
        cfg.coherent_ms[2], cfg.coherent_ms[3]);
    foreach (cfg.plans[p]) begin
      $display("channel %0d: band %0d satellite %0d slot index %0d, mode %0d, profile %0d, half spacing %0d, code offset %.2f chip",
               cfg.plans[p].ch, cfg.plans[p].band, cfg.plans[p].sat, cfg.plans[p].slot_index,
               cfg.plans[p].mode, cfg.plans[p].profile, cfg.plans[p].half_spacing,
               cfg.plans[p].code_offset_chips);
    end
  endfunction

  // Loop gains of every profile, the PLL gains scaled per profile
  task load_profiles();
    bit [31:0] word;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      word = 32'h0008_1661;
      word[15:0] = 16'(int'(word[15:0]) * cfg.profile_scale_pct[p] / 100);
      env.bus.write_ok(WIN_LOOP + 16'(64 * p) + 16'h00, word);
      word = 32'h0010_4C80;
      word[15:0] = 16'(int'(word[15:0]) * cfg.profile_scale_pct[p] / 100);
      env.bus.write_ok(WIN_LOOP + 16'(64 * p) + 16'h04, word);
      env.bus.write_ok(WIN_LOOP + 16'(64 * p) + 16'h0C, 32'h000C_9C40);
      env.bus.write_ok(WIN_LOOP + 16'(64 * p) + 16'h14, 32'h000E_9C40);
      env.bus.write_ok(WIN_LOOP + 16'(64 * p) + 16'h1C, 32'h0008_0508);
    end
  endtask

  task configure_meander();
    bit [31:0] coherent;
    coherent = 0;
    foreach (cfg.coherent_ms[p]) coherent[4*p+:4] = 4'(cfg.coherent_ms[p]);
    env.bus.write_ok(WIN_MTM + REG_MTM_COH, coherent);
    if (cfg.sync_minimum == 8) env.bus.write_ok(WIN_MTM + REG_MTM_SYNC, 32'h0001_0008);
    if (cfg.sync_minimum == 1) env.bus.write_ok(WIN_MTM + REG_MTM_SYNC, 32'h0000_0001);
  endtask

  function int rate_of(int band);
    return cfg.bands[band].rate_khz;
  endfunction

  // Every planned start, each against the admission rule
  task start_all();
    bit [31:0] value;
    longint unsigned writer;
    foreach (cfg.plans[p]) begin
      jsh_channel_plan plan = cfg.plans[p];
      if (cfg.admits(load_khz, rate_of(plan.band))) begin
        env.start_on_truth(plan);
        load_khz += rate_of(plan.band);
        admitted[plan.ch] = 1;
      end else begin
        env.writer_block(plan.band, writer);
        stage_cfg(plan.band, plan.slot_index, plan.mode, plan.profile, plan.half_spacing);
        env.stage_block(writer + 4);
        refused_command(OP_START, plan.ch, CMD_CONFIG_REJECTED, "start past the admission limit");
      end
      env.bus.read_ok(sched_reg(REG_LOAD_KHZ), value);
      jsh_check::expect_equal(value, load_khz, "LOAD_KHZ after a start");
    end
  endtask

  // A refused command raises IRQ_CMD_REFUSED and changes nothing
  task refused_command(bit [3:0] op, int ch, int code, string what);
    clear_irq(IRQ_CMD_REFUSED);
    expect_command(op, ch, code, what);
    expect_irq(IRQ_CMD_REFUSED, 1, what);
    clear_irq(IRQ_CMD_REFUSED);
    refusals_checked++;
  endtask

  function int pick(bit want_admitted, int mode = -1);
    int found[$];
    foreach (cfg.plans[p]) begin
      if (admitted[cfg.plans[p].ch] != want_admitted) continue;
      if (mode >= 0 && cfg.plans[p].mode != mode) continue;
      if (want_admitted && updated[cfg.plans[p].ch]) continue;
      found.push_back(p);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  function int idle_channel();
    int found[$];
    foreach (admitted[c]) if (!admitted[c] && env.model.channels[c].runs.num() == 0) found.push_back(c);
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  // One command that breaks a rule, with the code the rules give in their order
  task probe_refusal();
    int kind;
    int p;
    int ch;
    int band;
    int code;
    longint unsigned writer;
    jsh_channel_plan plan;

    kind = $urandom_range(0, 8);
    band = 0;
    env.writer_block(band, writer);
    case (kind)
      0: begin
        ch = idle_channel();
        if (ch < 0 || writer < 40) return;
        stage_cfg(band, 0, MODE_OPEN);
        env.stage_block(writer - 15 - $urandom_range(0, 20));
        code = cfg.admits(load_khz, rate_of(band)) ? CMD_START_LATE : CMD_CONFIG_REJECTED;
        refused_command(OP_START, ch, code, "start 15 or more blocks below W");
      end
      1: begin
        p = pick(1);
        if (p < 0) return;
        plan = cfg.plans[p];
        env.writer_block(plan.band, writer);
        stage_cfg(plan.band, plan.slot_index, plan.mode, plan.profile, plan.half_spacing);
        env.stage_block(writer + 4);
        // Admission is judged before BUSY, and the channel already counts in the load
        code = cfg.admits(load_khz, rate_of(plan.band)) ? CMD_BUSY : CMD_CONFIG_REJECTED;
        refused_command(OP_START, plan.ch, code, "start of an active channel");
      end
      2: begin
        p = pick(1);
        if (p < 0) return;
        plan = cfg.plans[p];
        env.writer_block(plan.band, writer);
        env.stage_block(writer - 1 - $urandom_range(0, 5));
        refused_command(OP_STOP, plan.ch, CMD_STOP_LATE, "stop below W");
      end
      3: begin
        p = pick(1, MODE_OPEN);
        if (p < 0) return;
        plan = cfg.plans[p];
        env.writer_block(plan.band, writer);
        env.stage_block(writer - 1 - $urandom_range(0, 5));
        env.bus.write_ok(sched_reg(REG_CMD_DOPPLER), plan.doppler_word);
        env.bus.write_ok(sched_reg(REG_CMD_CODE_CORR), 0);
        refused_command(OP_UPDATE, plan.ch, CMD_UPDATE_LATE, "update below W");
      end
      4: begin
        p = pick(1, MODE_CLOSED);
        if (p < 0) return;
        plan = cfg.plans[p];
        env.writer_block(plan.band, writer);
        env.stage_block(writer + 4);
        refused_command(OP_UPDATE, plan.ch, CMD_BAD_ARG, "update of a closed-loop channel");
      end
      5: begin
        ch = idle_channel();
        if (ch < 0) return;
        stage_cfg(band, $urandom_range(0, 13), MODE_OPEN, 0, 16'h8000, 0, 511);
        env.stage_block(writer + 4);
        refused_command(OP_START, ch, CMD_BAD_ARG, "start at chip 511");
      end
      6: begin
        ch = idle_channel();
        if (ch < 0) return;
        if (NUM_BANDS == 1 && $urandom_range(0, 1) == 0) stage_cfg(1, 0, MODE_OPEN);
        else if ($urandom_range(0, 1) == 0) stage_cfg(band, $urandom_range(14, 15), MODE_OPEN);
        else stage_cfg(band, 0, 3);
        // The stage block lies far below W, and BAD_ARG still comes first
        env.stage_block((writer > 40) ? writer - 40 : 0);
        refused_command(OP_START, ch, CMD_BAD_ARG, "start with a band, slot or mode out of range");
      end
      7: begin
        ch = $urandom_range(NUM_CHANNELS, 63);
        env.stage_block(writer + 4);
        stage_cfg(band, 0, MODE_OPEN);
        refused_command(bit'($urandom_range(0, 1)) ? OP_STOP : OP_START, ch, CMD_BAD_ARG,
                        "channel past the build");
      end
      default: begin
        ch = idle_channel();
        if (ch < 0) return;
        env.stage_block(writer + 4);
        refused_command(OP_STOP, ch, CMD_NOT_ACTIVE, "stop of an idle channel");
      end
    endcase
  endtask

  // Rate and core clock writes that would break the admission rule are refused
  task probe_rate();
    int count;
    int band;
    longint unsigned value;
    longint limit;
    bit [31:0] held;
    limit = 9 * longint'(NUM_LANES) * cfg.core_khz;
    band = $urandom_range(0, NUM_BANDS - 1);
    if (!cfg.bands[band].used) band = 0;
    count = 0;
    foreach (cfg.plans[p]) if (admitted[cfg.plans[p].ch] && cfg.plans[p].band == band) count++;
    if (count == 0) return;
    if ($urandom_range(0, 1) == 0) begin
      // Smallest rate of the band that breaks the rule, and a little more
      value = (limit - 10 * (load_khz - count * rate_of(band))) / (10 * count) + 1;
      value += $urandom_range(0, 300);
      if (value > 65535) return;
      env.bus.read_ok(sched_reg(REG_BAND_KHZ0 + 16'(4 * band)), held);
      expect_write_refused(sched_reg(REG_BAND_KHZ0 + 16'(4 * band)), 32'(value),
                           CMD_CONFIG_REJECTED, "band rate past the admission limit");
      expect_reg(sched_reg(REG_BAND_KHZ0 + 16'(4 * band)), held, "BAND_KHZ after the refusal");
    end else begin
      // Largest core clock that breaks the rule, and a little less
      value = (10 * load_khz - 1) / (9 * NUM_LANES);
      value -= $urandom_range(0, 300);
      if (value < 1000 || value > 1000000) return;
      expect_write_refused(sched_reg(REG_CORE_KHZ), 32'(value), CMD_CONFIG_REJECTED,
                           "core clock below the admitted load");
      expect_reg(sched_reg(REG_CORE_KHZ), cfg.core_khz, "CORE_KHZ after the refusal");
    end
    refusals_checked++;
  endtask

  // Host updates of open-loop channels, spaced more than 16 blocks apart
  task run_updates();
    longint unsigned writer;
    for (int u = 0; u < cfg.updates; u++) begin
      run_ms(0.4);
      foreach (cfg.plans[p]) begin
        jsh_channel_plan plan = cfg.plans[p];
        if (!admitted[plan.ch] || plan.mode != MODE_OPEN || $urandom_range(0, 1) == 0) continue;
        env.writer_block(plan.band, writer);
        env.update_channel(plan.ch, writer + $urandom_range(2, 4),
                           plan.doppler_word + 32'($urandom_range(0, 4000)) - 2000,
                           32'($urandom_range(0, 2000)) - 1000);
        updated[plan.ch] = 1;
      end
    end
  endtask

  // Faults

  task aw_stall();
    int cycles;
    cycles = $urandom_range(1500, 6000);
    env.mem.write_hold = 1;
    repeat (cycles) @(posedge env.core_vif.clk);
    env.mem.write_hold = 0;
  endtask

  task record_error(bit [1:0] resp);
    bit [31:0] value;
    env.mem.error_resp = resp;
    env.mem.error_low = cfg.ring_base;
    env.mem.error_high = cfg.ring_base + cfg.ring_size - 1;
    // A TIC record at the latest every 2 ms hits the window
    for (int k = 0; k < 150; k++) begin
      #(20us);
      env.bus.read_ok(WIN_MEAS + REG_REC_STATUS, value);
      if (value[0]) break;
    end
    env.mem.error_low  = '1;
    env.mem.error_high = '0;
    env.bus.read_ok(WIN_MEAS + REG_REC_STATUS, value);
    if (value[0] != 1 || value[3:2] != resp)
      jsh_check::fail($sformatf("REC_STATUS 0x%08h after response %0d", value, resp));
    expect_irq(IRQ_REC_AXI_ERROR, 1, "record write error");
    #($urandom_range(20, 200) * 1us);
    env.bus.read_ok(WIN_MEAS + REG_REC_DROPPED, value);
    env.bus.write_ok(WIN_MEAS + REG_REC_STATUS, 1);
    #(1us);
    expect_reg(WIN_MEAS + REG_REC_STATUS, 0, "REC_STATUS after the clear", 32'h1);
    clear_irq(IRQ_REC_AXI_ERROR);
  endtask

  task offer_samples(int band, int cycles);
    repeat (cycles) begin
      @(negedge env.adc_vif[band].clk);
      env.adc_vif[band].valid  = 1;
      env.adc_vif[band].data_i = 4'($urandom());
      env.adc_vif[band].data_q = 4'($urandom());
    end
  endtask

  // ADC reset of one band in mid-traffic; its channels stop with INPUT_LOST and start again
  task adc_reset();
    int band;
    longint unsigned from_sample;
    longint unsigned index;
    longint unsigned flushed;
    bit [31:0] status;
    bit [7:0] old_gen;

    band = cfg.bands[NUM_BANDS-1].used ? $urandom_range(0, NUM_BANDS - 1) : 0;
    env.model.lag_blocks = 16;
    run_ms(0.6);
    pause_polling();
    from_sample = env.model.bands[band].index_seen;
    old_gen = env.model.bands[band].tbgen;
    clear_irq(IRQ_TIMEBASE_B0 + band);
    clear_irq(IRQ_CH_ERROR_STOP);

    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 0;
    env.adc[band].enable = 0;
    offer_samples(band, $urandom_range(4, 40));
    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 1;
    offer_samples(band, 1);
    @(posedge env.adc_vif[band].clk);
    #(3us);

    // Samples still in the FIFO at the reset were flushed and never counted
    index_now(band, index);
    flushed = env.monitor[band].count - index;
    if (flushed > 16) jsh_check::fail($sformatf("%0d samples lost across the reset", flushed));
    repeat (flushed) void'(env.model.bands[band].samples.pop_back());
    env.monitor[band].count = index;

    adopt_error_stops(band, STOP_INPUT_LOST, from_sample);
    env.model.lag_blocks = 0;
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[15:8] == old_gen) jsh_check::fail("time-base generation unchanged by the ADC reset");
    env.model.bands[band].tbgen = status[15:8];
    // The model lagged, so records it forms from here on reach back 16 blocks before the break
    record_check.open_tbgen_window(band, (from_sample > 17 * BLOCK_SAMPLES) ?
                                   from_sample - 17 * BLOCK_SAMPLES : 0,
                                   index + 4 * BLOCK_SAMPLES, old_gen);
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "ADC reset");

    env.adc[band].enable = 1;
    start_checked_polling();
    #(20us);
    foreach (cfg.plans[p]) begin
      if (cfg.plans[p].band != band || !admitted[cfg.plans[p].ch]) continue;
      expect_irq(IRQ_CH_ERROR_STOP, 1, "channels stopped by the ADC reset");
      env.start_on_truth(cfg.plans[p]);
    end
  endtask

  task inject_fault();
    case (cfg.fault)
      FAULT_AW_STALL: aw_stall();
      FAULT_REC_SLVERR: record_error(2'b10);
      FAULT_REC_DECERR: record_error(2'b11);
      FAULT_ADC_RESET: adc_reset();
      default: ;
    endcase
  endtask

  // Prompt against the noise arm on channels that sit on their satellite
  function void inspect(jsh_record record);
    int ch;
    ch = int'(record.words[0][55:48]);
    if (record.rtype() == REC_DUMP && ch < NUM_CHANNELS && env.scoreboard.on_signal[ch] &&
        record.words[1][63:32] >= 2)
      env.scoreboard.add_power(ch, record);
  endfunction

  function void check_power();
    int weighed;
    weighed = 0;
    foreach (env.scoreboard.on_signal[c]) begin
      if (!env.scoreboard.on_signal[c] || env.scoreboard.power_dumps[c] == 0) continue;
      weighed++;
      if (!env.scoreboard.sees_satellite(c))
        jsh_check::fail($sformatf("channel %0d does not see its satellite: prompt %.3g noise %.3g over %0d dumps",
                                  c, env.scoreboard.prompt_power[c], env.scoreboard.noise_power[c],
                                  env.scoreboard.power_dumps[c]));
    end
    $display("%s: %0d channels weighed on their satellite", name, weighed);
  endfunction

  // Register states that coverage samples while the channels still run
  task look_around();
    bit [31:0] value;
    foreach (cfg.plans[p])
      env.bus.read_ok(WIN_MTM + REG_MTM_CH0 + 16'(4 * cfg.plans[p].ch), value);
    env.bus.read_ok(WIN_MTM + REG_MTM_FIFO_STATUS, value);
    env.bus.read_ok(REG_IRQ_STATUS, value);
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.bus.read_ok(env.input_reg(b, REG_IN_STATUS), value);
  endtask

  task scenario_body();
    env.cov.sample_run(cfg);
    record_check.lossy = cfg.fault inside {FAULT_AW_STALL, FAULT_REC_SLVERR, FAULT_REC_DECERR};
    configure_meander();
    load_profiles();
    foreach (cfg.bands[b])
      if (cfg.bands[b].used) env.enable_tic(b, $urandom_range(3, 20), $urandom_range(0, 255));
    start_checked_polling();
    start_all();

    run_ms(0.3);
    repeat (cfg.refusal_probes) probe_refusal();
    repeat (cfg.rate_probes) probe_rate();
    run_updates();
    run_ms(cfg.signal_ms * 0.3);
    inject_fault();
    run_ms(cfg.signal_ms * 0.4);
    look_around();
    $display("%s: %0d refusals checked", name, refusals_checked);
  endtask

  // Symbol FIFO entries against the model, and the load back at 0 once every channel is idle
  task check_symbols();
    bit [31:0] value;
    bit [31:0] entry;
    int count;
    count = 0;
    forever begin
      env.bus.read_ok(WIN_MTM + REG_MTM_FIFO, value);
      if (value == 0) break;
      count++;
      if (env.model.mtm.fifo.size() == 0) begin
        jsh_check::fail($sformatf("FIFO entry 0x%08h that the model lacks", value));
        continue;
      end
      entry = env.model.mtm.fifo.pop_front();
      jsh_check::expect_equal(value, entry, $sformatf("FIFO entry %0d", count));
    end
    jsh_check::expect_equal(env.model.mtm.fifo.size(), 0, "FIFO entries left in the model");
    expect_reg(sched_reg(REG_LOAD_KHZ), 0, "LOAD_KHZ after every stop");
    $display("%s: %0d symbol FIFO entries", name, count);
  endtask

  virtual task body();
    record_check = new(env);
    scenario_body();
    finish_checked();
    check_symbols();
    check_power();
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask
endclass
