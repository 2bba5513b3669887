// Top-level environment: agents, model and scoreboard, and the common host sequences

class jsh_env;
  jsh_run_cfg cfg;
  virtual jsh_core_if core_vif;
  virtual jsh_axil_if axil_vif;
  virtual jsh_axi_if axi_vif;
  virtual jsh_adc_if adc_vif[NUM_BANDS];

  jsh_ref_model model;
  jsh_scoreboard scoreboard;
  jsh_coverage cov;
  jsh_notch_coverage notch_cov;
  jsh_blanker_coverage blank_cov;
  bit notch_sampled = 0;
  jsh_axil_master bus;
  jsh_axi_mem mem;
  jsh_ring_reader ring;
  jsh_scenario scenario;
  jsh_adc_driver adc[NUM_BANDS];
  jsh_adc_monitor monitor[NUM_BANDS];

  bit polling = 0;
  longint unsigned first_start_sample = 0;
  longint unsigned final_index[NUM_BANDS];
  int starts = 0;

  function new(jsh_run_cfg cfg, virtual jsh_core_if core_vif, virtual jsh_axil_if axil_vif,
               virtual jsh_axi_if axi_vif);
    this.cfg = cfg;
    this.core_vif = core_vif;
    this.axil_vif = axil_vif;
    this.axi_vif = axi_vif;
  endfunction

  function void build();
    model = new();
    scoreboard = new(model);
    mem = new(axi_vif);
    if (cfg.loopback) begin
      jsh_loop_bus loop_bus = new(axil_vif, model, mem);
      bus = loop_bus;
    end else begin
      bus = new(axil_vif, model);
    end
    mem.aw_ready_pct = cfg.aw_ready_pct;
    mem.w_ready_pct = cfg.w_ready_pct;
    mem.b_delay_max = cfg.b_delay_max;
    ring = new(bus, mem);
    cov = new();
    notch_cov = new();
    blank_cov = new();
    bus.cov = cov;
    mem.cov = cov;
    ring.cov = cov;
    scenario = new();
    if (cfg.scenario_path != "") scenario.load(cfg.scenario_path);
    foreach (cfg.sats[k]) scenario.sats.push_back(cfg.sats[k]);
    foreach (adc[b]) begin
      adc[b] = new(adc_vif[b], b, cfg.bands[b]);
      monitor[b] = new(adc_vif[b], b, model);
      foreach (scenario.sats[k]) if (scenario.sats[k].band == b) adc[b].add_sat(scenario.sats[k]);
      foreach (scenario.trains[k]) if (scenario.trains[k].band == b) adc[b].add_pulses(scenario.trains[k], 0);
    end
  endfunction

  function real adc_half_period(int band);
    return 1.0e9 / (2.0 * cfg.bands[band].rate_hz);
  endfunction

  // Resets, clocks and agents
  task reset();
    core_vif.rst_n <= 0;
    foreach (adc_vif[b]) begin
      adc_vif[b].rst_n <= 0;
      adc_vif[b].half_period = adc_half_period(b);
    end
    start_agents();
    repeat (40) @(posedge core_vif.clk);
    foreach (adc_vif[b]) adc_vif[b].rst_n <= 1;
    repeat (20) @(posedge core_vif.clk);
    core_vif.rst_n <= 1;
    // Let both resets settle in every domain before a sample counts
    #(2000ns);
    foreach (monitor[b]) monitor[b].accepting = 1;
  endtask

  task start_agents();
    bus.idle();
    mem.run();
    cov.watch(core_vif, axil_vif, adc_vif);
    foreach (adc[b]) begin
      fork
        automatic int band = b;
        begin
          adc[band].run();
        end
        begin
          monitor[band].run();
        end
      join_none
    end
  endtask

  function bit [15:0] input_reg(int band, bit [15:0] offset);
    return WIN_INPUT + 16'(band) * INPUT_BAND_STRIDE + offset;
  endfunction

  function bit [15:0] nco_reg(int band, bit [15:0] offset);
    return WIN_NCO + 16'(band) * NCO_BAND_STRIDE + offset;
  endfunction

  function bit [15:0] tic_reg(int band, bit [15:0] offset);
    return WIN_MEAS + offset + 16'(band) * MEAS_BAND_STRIDE;
  endfunction

  task configure();
    bit [31:0] value;
    real rate;

    bus.read_ok(REG_ID, value);
    jsh_check::expect_equal(value, JSH_ID_VALUE, "ID");
    bus.read_ok(REG_BUILD, value);
    jsh_check::expect_equal(value, {16'b0, 8'(NUM_CHANNELS), 4'(NUM_LANES), 4'(NUM_BANDS)},
                            "BUILD");

    foreach (cfg.bands[b]) begin
      if (!cfg.bands[b].used) continue;
      rate = cfg.bands[b].rate_hz;
      bus.write_ok(input_reg(b, REG_IN_CTRL), {
                   28'b0, 2'(cfg.bands[b].encoding), 2'(cfg.bands[b].width - 1)});
      bus.write_ok(nco_reg(b, REG_NCO_BASE), jsh_frontend::word(
                   (jsh_frontend::if_base(b) + cfg.bands[b].if_offset_hz) / rate));
      bus.write_ok(nco_reg(b, REG_NCO_SPACING), jsh_frontend::word(
                   jsh_frontend::rf_spacing(b) / rate));
      bus.write_ok(nco_reg(b, REG_NCO_FIRST_SLOT), 32'(5'(cfg.bands[b].first_slot)));
      bus.write_ok(nco_reg(b, REG_NCO_CHIP_RATE), jsh_frontend::word(511.0e3 / rate));
      for (int i = 0; i < NUM_SLOTS; i++) begin
        bus.write_ok(nco_reg(b, REG_NCO_RATIO0 + 16'(4 * i)), jsh_frontend::word(
                     511.0e3 / jsh_frontend::slot_rf(b, i + cfg.bands[b].first_slot), 40));
      end
      bus.write_ok(WIN_SCHED + REG_BAND_KHZ0 + 16'(4 * b), 32'(int'($ceil(rate / 1000.0))));
    end
    if (cfg.core_khz != 333000) bus.write_ok(WIN_SCHED + REG_CORE_KHZ, 32'(cfg.core_khz));

    mem.words.delete();
    // A ring size of 0 leaves the ring and the writer to the test
    if (cfg.ring_size != 0) begin
      ring.place(cfg.ring_base, cfg.ring_size);
      bus.write_ok(WIN_MEAS + REG_RING_BASE_LO, cfg.ring_base[31:0]);
      bus.write_ok(WIN_MEAS + REG_RING_BASE_HI, {24'b0, cfg.ring_base[39:32]});
      bus.write_ok(WIN_MEAS + REG_RING_SIZE, cfg.ring_size);
      bus.write_ok(WIN_MEAS + REG_MEAS_CTRL, {29'b0, cfg.status_records, cfg.dump_records, 1'b1});
    end
    bus.write_ok(REG_IRQ_ENABLE, '1);
  endtask

  function void start_adc();
    foreach (adc[b]) adc[b].enable = cfg.bands[b].used;
  endfunction

  task writer_block(int band, output longint unsigned block);
    bit [31:0] index;
    bus.read_ok(input_reg(band, REG_IN_INDEX_LO), index);
    block = longint'(index) / BLOCK_SAMPLES;
  endtask

  // TIC grid of a band, first TIC a few blocks ahead of the writer
  task enable_tic(int band, int ahead_blocks = 6, int offset = 123);
    longint unsigned block;
    longint unsigned base;
    longint unsigned period;
    writer_block(band, block);
    base   = (block + ahead_blocks) * BLOCK_SAMPLES + offset;
    period = longint'($floor(cfg.tic_ms * 1.0e-3 * cfg.bands[band].rate_hz + 0.5));
    bus.write_ok(tic_reg(band, REG_TIC_PERIOD), 32'(period));
    bus.write_ok(tic_reg(band, REG_TIC_BASE_LO), base[31:0]);
    bus.write_ok(tic_reg(band, REG_TIC_BASE_HI), {16'b0, base[47:32]});
    bus.write_ok(tic_reg(band, REG_TIC_CTRL), 1);
  endtask

  task command(bit [3:0] op, int ch, output bit [31:0] result);
    bit [1:0] resp;
    bus.write(WIN_SCHED + REG_CMD, {18'b0, 6'(ch), 4'b0, op}, resp);
    bus.read_ok(WIN_SCHED + REG_CMD_RESULT, result);
  endtask

  task command_ok(bit [3:0] op, int ch);
    bit [31:0] result;
    command(op, ch, result);
    if (result[3:0] != CMD_OK)
      jsh_check::fail($sformatf("op %0d on channel %0d refused with result %0d", op, ch, result[3:0]
                      ));
  endtask

  task stage_block(longint unsigned block);
    bus.write_ok(WIN_SCHED + REG_CMD_BLOCK_LO, block[31:0]);
    bus.write_ok(WIN_SCHED + REG_CMD_BLOCK_HI, {24'b0, block[39:32]});
  endtask

  task start_channel(jsh_channel_plan plan, longint unsigned block, bit [31:0] doppler,
                     bit [31:0] code_corr, int chip, bit [31:0] code_frac, bit [31:0] carr_frac);
    bus.write_ok(
        WIN_SCHED + REG_CMD_CFG, {
        plan.half_spacing, 2'b0, 2'(plan.mode), 2'b0, 2'(plan.profile), 4'(plan.slot_index), 3'b0,
        1'(plan.band)});
    stage_block(block);
    bus.write_ok(WIN_SCHED + REG_CMD_DOPPLER, doppler);
    bus.write_ok(WIN_SCHED + REG_CMD_CODE_CORR, code_corr);
    bus.write_ok(WIN_SCHED + REG_CMD_CODE_CHIP, 32'(chip));
    bus.write_ok(WIN_SCHED + REG_CMD_CODE_FRAC, code_frac);
    bus.write_ok(WIN_SCHED + REG_CMD_CARR_FRAC, carr_frac);
    command_ok(OP_START, plan.ch);
    if (starts == 0) first_start_sample = block * BLOCK_SAMPLES;
    starts++;
  endtask

  // Start on the satellite's truth at the start sample, shifted by the plan's offsets. The
  // start block is the plan's delay past the writer block, unless a block is given.
  task start_on_truth(jsh_channel_plan plan, longint at_block = -1);
    longint unsigned block;
    longint unsigned sample;
    jsh_sat sat;
    real rate;
    real code;
    real carrier;
    real doppler;

    sat = scenario.find(plan.sat);
    if (sat == null) return;
    if (at_block >= 0) begin
      block = longint'(at_block);
    end else begin
      writer_block(plan.band, block);
      block += plan.start_delay_blocks;
    end
    sample = block * BLOCK_SAMPLES;
    rate = cfg.bands[plan.band].rate_hz;
    code = adc[plan.band].code_at(sat, sample) + plan.code_offset_chips;
    code = code - 511.0 * $floor(code / 511.0);
    carrier = adc[plan.band].carrier_at(sat, sample);
    doppler = adc[plan.band].doppler_at(sat, sample) + plan.doppler_offset_hz;
    plan.doppler_word = jsh_frontend::word(doppler / rate);
    start_channel(plan, block, plan.doppler_word, 0, int'($floor(code)), jsh_frontend::word(
                  jsh_frontend::wrap_unit(code)), jsh_frontend::word(carrier));
    scoreboard.on_signal[plan.ch] = cfg.check_signal && plan.code_offset_chips == 0.0 &&
        plan.doppler_offset_hz == 0.0 && sat.cn0_dbhz >= 44.0;
  endtask

  task update_channel(int ch, longint unsigned block, bit [31:0] doppler, bit [31:0] code_corr);
    stage_block(block);
    bus.write_ok(WIN_SCHED + REG_CMD_DOPPLER, doppler);
    bus.write_ok(WIN_SCHED + REG_CMD_CODE_CORR, code_corr);
    command_ok(OP_UPDATE, ch);
  endtask

  task stop_channel(int ch, longint unsigned block);
    stage_block(block);
    command_ok(OP_STOP, ch);
  endtask

  // Host loop: take records, let the model catch up and compare
  task poll_once();
    jsh_record taken[$];
    bit [31:0] index;
    ring.poll(taken);
    foreach (cfg.bands[b]) if (cfg.bands[b].used) bus.read_ok(input_reg(b, REG_IN_INDEX_LO), index);
    model.advance();
    foreach (taken[k]) scoreboard.take(taken[k]);
    scoreboard.compare_all();
  endtask

  task start_polling();
    polling = 1;
    fork
      begin
        while (polling) begin
          #(cfg.poll_ns * 1ns);
          if (polling) poll_once();
        end
      end
    join_none
  endtask

  // Wait until a band has taken a number of samples past the first start
  task wait_samples(int band, longint unsigned samples);
    while (monitor[band].count < first_start_sample + samples) #(1000ns);
  endtask

  task run_signal(real ms);
    wait_samples(0, longint'(ms * 1.0e-3 * cfg.bands[0].rate_hz));
  endtask

  // Only the record ring may have been written, and only by its own ID
  function void check_memory();
    bit [AXI_ADDR_W-1:0] addr;
    foreach (mem.bursts_by_id[id]) begin
      if (id != AXI_ID_RECORD)
        jsh_check::fail($sformatf("%0d write bursts with ID %0d", mem.bursts_by_id[id], id));
    end
    foreach (mem.words[word]) begin
      addr = {word, 3'b0};
      if (addr < cfg.ring_base || addr >= cfg.ring_base + cfg.ring_size)
        jsh_check::fail($sformatf("write to 0x%010h outside the record ring", addr));
    end
  endfunction

  // Stop every channel the model runs, drain everything and check the totals
  task finish();
    longint unsigned block[NUM_BANDS];
    bit [31:0] value;
    bit [31:0] last_write;
    int waits;
    bit busy;

    foreach (cfg.bands[b]) if (cfg.bands[b].used) writer_block(b, block[b]);
    foreach (model.channels[c]) begin
      if (model.channels[c].running && !model.channels[c].stop_pending)
        stop_channel(c, block[model.channels[c].band] + 2);
    end

    waits = 0;
    do begin
      #(2000ns);
      busy = 0;
      foreach (model.channels[c]) begin
        if (model.channels[c].runs.num() == 0) continue;
        bus.read_ok(WIN_CHAN + 16'(c) * CHAN_STRIDE + REG_CH_STATE, value);
        if (value[1:0] != 0) busy = 1;
      end
      waits++;
    end while (busy && waits < 200);
    if (busy) jsh_check::fail("channels still active 400 us after their stop block");

    foreach (adc[b]) adc[b].enable = 0;
    #(4000ns);
    foreach (cfg.bands[b]) begin
      final_index[b] = 0;
      if (!cfg.bands[b].used) continue;
      bus.read_ok(input_reg(b, REG_IN_INDEX_LO), value);
      final_index[b] = value;
      jsh_check::expect_equal(value, monitor[b].count, $sformatf("band %0d sample index", b));
      bus.read_ok(input_reg(b, REG_IN_STATUS), value);
      jsh_check::expect_equal(value[0], 0, $sformatf("band %0d overrun flag", b));
      jsh_check::expect_equal(value[15:8], model.bands[b].tbgen, $sformatf("band %0d generation", b
                              ));
      bus.read_ok(input_reg(b, REG_IN_DROPPED), value);
      jsh_check::expect_equal(value, 0, $sformatf("band %0d dropped samples", b));
    end

    last_write = '1;
    waits = 0;
    forever begin
      poll_once();
      bus.read_ok(WIN_MEAS + REG_RING_WR, value);
      if (value == last_write || ++waits > 100) break;
      last_write = value;
      #(2000ns);
    end
    polling = 0;

    scoreboard.final_check(final_index);
    check_memory();
    bus.read_ok(WIN_MEAS + REG_REC_DROPPED, value);
    jsh_check::expect_equal(value, 0, "REC_DROPPED");
    bus.read_ok(WIN_MEAS + REG_REC_STATUS, value);
    jsh_check::expect_equal(value[0], 0, "record writer stopped");
    $display("%s", scoreboard.summary());
    $display("%s", scoreboard.loop_summary());
    $display("ring: %0d records, %0d words; register accesses: %0d; core cycles: %0d",
             ring.records, ring.words, bus.accesses, core_vif.cycles);
    sample_notch();
  endtask

  // Every band's cascade and blanker as far as the model ran them, once a run
  function void sample_notch();
    if (notch_sampled) return;
    notch_sampled = 1;
    foreach (model.bands[b]) begin
      notch_cov.sample_sections(model.bands[b].notch);
      blank_cov.sample_blanker(model.bands[b].blanker);
    end
    notch_cov.sample_commits(model.notch_results);
    foreach (model.notch_results[k]) blank_cov.sample_result(0, model.notch_results[k]);
    foreach (model.width_results[k]) blank_cov.sample_result(1, model.width_results[k]);
  endfunction
endclass
