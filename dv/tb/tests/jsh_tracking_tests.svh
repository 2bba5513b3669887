// Tracking tests: open-loop channels on synthesized satellites, every record against the model

class jsh_test_one_channel extends jsh_test;
  function new(string name = "one_channel");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("one_channel.scn");
    cfg.signal_ms = 3.0;
    plan_channels(1);
  endfunction
endclass

class jsh_test_all_channels extends jsh_test;
  function new(string name = "all_channels");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
    end
    cfg.signal_ms = 20.0;
    cfg.aw_ready_pct = 70;
    cfg.w_ready_pct = 80;
    cfg.b_delay_max = 6;
    plan_channels(NUM_CHANNELS);
    // Even channels close their loops, odd ones run open
    foreach (cfg.plans[p]) if (p % 2 == 0) cfg.plans[p].mode = MODE_CLOSED;
  endfunction
endclass

// Closed loops started near the truth, every update and annotation against the model
class jsh_test_closed_loop extends jsh_test;
  function new(string name = "closed_loop");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.signal_ms = 20.0;
    // Half-millisecond TICs for more records with a loop annotation
    cfg.tic_ms = 0.5;
    plan_channels(4);
    foreach (cfg.plans[p]) begin
      cfg.plans[p].mode = MODE_CLOSED;
      cfg.plans[p].doppler_offset_hz = 15.0 * (p - 1.5);
      cfg.plans[p].code_offset_chips = 0.05 * p;
    end
  endfunction
endclass

// Two satellites on one slot, each with its own channel
class jsh_test_shared_slot extends jsh_test;
  function new(string name = "shared_slot");
    super.new(name);
  endfunction

  function void setup();
    jsh_channel_plan plan;
    cfg.scenario_path = case_file("shared_slot.scn");
    cfg.signal_ms = 3.0;
    // The scenario puts the second satellite of the slot last
    plan = cfg.add_channel(0, 0, 0, 0);
    plan = cfg.add_channel(1, 3, 0, 0);
    plan = cfg.add_channel(2, 1, 0, 0);
    plan.code_offset_chips = 100.0;
  endfunction

  function void check_scenario();
    if (env.scenario.find(0).slot != env.scenario.find(3).slot)
      jsh_check::fail("shared_slot.scn does not put satellites 0 and 3 on one slot");
  endfunction

  task body();
    check_scenario();
    foreach (cfg.plans[p]) cfg.plans[p].slot_index = env.scenario.find(cfg.plans[p].sat).slot + 7;
    super.body();
  endtask
endclass

// A host update, a code epoch and a TIC on one sample
class jsh_test_update_on_epoch extends jsh_test;
  function new(string name = "update_on_epoch");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("one_channel.scn");
    cfg.signal_ms = 3.0;
    plan_channels(3);
    foreach (cfg.plans[p]) cfg.plans[p].rank = 0;
  endfunction

  task body();
    jsh_band_model band;
    jsh_sat sat;
    longint unsigned writer;
    longint unsigned start_block;
    longint unsigned epoch_block;
    longint unsigned epoch_sample;
    longint unsigned position;
    longint unsigned samples;
    bit [31:0] doppler;
    bit [31:0] code_word;
    real rate;

    band = env.model.bands[0];
    sat = env.scenario.find(cfg.plans[0].sat);
    rate = cfg.bands[0].rate_hz;
    doppler = jsh_frontend::word(sat.doppler_hz / rate);
    code_word =
        jsh_math::code_word(band.chip_rate, band.ratio[cfg.plans[0].slot_index], doppler, 0);

    env.writer_block(0, writer);
    start_block  = writer + 8;
    epoch_block  = start_block + 20;
    epoch_sample = epoch_block * BLOCK_SAMPLES;

    // TIC 0 on the epoch sample, then one every millisecond
    env.bus.write_ok(env.tic_reg(0, REG_TIC_PERIOD), 32'(int'(rate / 1000.0)));
    env.bus.write_ok(env.tic_reg(0, REG_TIC_BASE_LO), epoch_sample[31:0]);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_BASE_HI), 0);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_CTRL), 1);
    env.start_polling();

    // Channel 0 wraps its code exactly at the epoch block; channel 1 half a block later
    for (int c = 0; c < 2; c++) begin
      samples  = (epoch_block - start_block) * BLOCK_SAMPLES + c * (BLOCK_SAMPLES / 2);
      position = (longint'(CODE_LEN) << 32) - samples * longint'(code_word);
      env.start_channel(cfg.plans[c], start_block, doppler, 0, int'(position >> 32), position[31:0],
                        32'h4000_0000);
    end
    env.start_on_truth(cfg.plans[2]);

    // Both take new words at the epoch block, and again 24 blocks later
    for (int c = 0; c < 3; c++)
      env.update_channel(c, epoch_block, doppler + 32'd2000, 32'(-300 * (c + 1)));
    env.wait_samples(0, (epoch_block + 4 - start_block) * BLOCK_SAMPLES);
    for (int c = 0; c < 3; c++) env.update_channel(c, epoch_block + 24, doppler - 32'd500, 0);
    env.run_signal(cfg.signal_ms);
  endtask
endclass

// Sample rate and ADC format of band 0 from the test name
class jsh_test_front_end extends jsh_test;
  real rate_hz;
  int  width;
  int  encoding;
  int  channels;

  function new(string name, real rate_hz, int width, int encoding, int channels);
    super.new(name);
    this.rate_hz = rate_hz;
    this.width = width;
    this.encoding = encoding;
    this.channels = channels;
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.bands[0].rate_hz = rate_hz;
    cfg.bands[0].width = width;
    cfg.bands[0].encoding = encoding;
    cfg.bands[0].junk_high_bits = 1;
    cfg.signal_ms = 3.0;
    plan_channels(channels);
    foreach (cfg.plans[p]) cfg.plans[p].half_spacing = 16'(1638 + 2000 * p);
  endfunction
endclass

// Random front end, channel count within the admission rule, spacings, offsets and updates
class jsh_random_choice;
  rand int rate_index;
  rand int width;
  rand int encoding;
  rand int channels;
  rand int aw_ready_pct;
  rand int w_ready_pct;
  rand int b_delay_max;
  rand int updates;

  constraint c_front {
    rate_index inside {[0 : 3]};
    width inside {[1 : 4]};
    encoding inside {[0 : 2]};
  }
  constraint c_load {
    channels inside {[1 : NUM_CHANNELS]};
    rate_index == 3 -> channels <= (NUM_LANES == 1 ? 7 : 14);
    channels <= 16;
  }
  constraint c_memory {
    aw_ready_pct inside {[30 : 100]};
    w_ready_pct inside {[30 : 100]};
    b_delay_max inside {[0 : 20]};
    updates inside {[0 : 3]};
  }
endclass

class jsh_test_random extends jsh_test;
  jsh_random_choice choice;
  real rates[4] = '{8.0e6, 16.368e6, 20.0e6, 40.0e6};

  function new(string name = "random");
    super.new(name);
    choice = new();
  endfunction

  function void setup();
    if (!choice.randomize()) jsh_check::fail("random choice has no solution");
    cfg.scenario_path = case_file("all_small.scn");
    cfg.bands[0].rate_hz = rates[choice.rate_index];
    cfg.bands[0].width = choice.width;
    cfg.bands[0].encoding = choice.encoding;
    cfg.aw_ready_pct = choice.aw_ready_pct;
    cfg.w_ready_pct = choice.w_ready_pct;
    cfg.b_delay_max = choice.b_delay_max;
    cfg.signal_ms = 3.0;
    cfg.tic_ms = 0.5 + $urandom_range(0, 10) * 0.1;
    plan_channels(choice.channels);
    foreach (cfg.plans[p]) begin
      cfg.plans[p].ch = p * (NUM_CHANNELS / cfg.plans.size());
      cfg.plans[p].half_spacing = 16'($urandom_range(1638, 32768));
      cfg.plans[p].start_delay_blocks = $urandom_range(2, 12);
      if ($urandom_range(0, 3) == 0) cfg.plans[p].code_offset_chips = $urandom_range(1, 40) * 0.25;
    end
    $display(
        "random: %.3f MS/s, %0d bits, encoding %0d, %0d channels, ready %0d/%0d%%, updates %0d",
        cfg.bands[0].rate_hz / 1.0e6, cfg.bands[0].width, cfg.bands[0].encoding, choice.channels,
        cfg.aw_ready_pct, cfg.w_ready_pct, choice.updates);
  endfunction

  task body();
    longint unsigned writer;
    int ch;
    foreach (cfg.bands[b])
      if (cfg.bands[b].used) env.enable_tic(b, $urandom_range(3, 20), $urandom_range(0, 255));
    env.start_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    // Updates spaced more than 16 blocks apart, as the host rules ask
    for (int u = 0; u < choice.updates; u++) begin
      env.wait_samples(0, (u + 1) * 24 * BLOCK_SAMPLES);
      env.writer_block(0, writer);
      foreach (cfg.plans[p]) begin
        ch = cfg.plans[p].ch;
        if ($urandom_range(0, 1) == 0) continue;
        env.update_channel(ch, writer + $urandom_range(2, 4),
                           cfg.plans[p].doppler_word + 32'($urandom_range(0, 4000)) - 2000,
                           32'($urandom_range(0, 2000)) - 1000);
      end
    end
    env.run_signal(cfg.signal_ms);
  endtask
endclass
