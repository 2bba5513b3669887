// TIC sequence and record ring: clears and restarts with lanes behind, enables at the writer
// block, restarts next to a pass and rings too small for a record

// Helpers for tests that stop the ADC stream at an exact sample index, so that W stays put
// while commands and TIC writes are judged
virtual class jsh_tic_test extends jsh_error_test;
  int band = 0;

  function new(string name);
    super.new(name);
  endfunction

  function longint unsigned writer_of(longint unsigned index);
    return (index - BLANK_DELAY) / BLOCK_SAMPLES;
  endfunction

  function bit [15:0] tic_reg(bit [15:0] offset);
    return env.tic_reg(band, offset);
  endfunction

  // Polling stays on until the stream is close to the index, and is off when this returns
  task stop_stream_at(longint unsigned index);
    longint unsigned seen;
    while (env.adc[band].driven + 400 < index) #(1us);
    pause_polling();
    while (env.adc[band].driven < index) @(negedge env.adc_vif[band].clk);
    env.adc[band].enable = 0;
    if (env.adc[band].driven != index)
      jsh_check::fail($sformatf("stream stopped at %0d samples, asked for %0d", env.adc[band].driven,
                                index));
    #(4us);
    index_now(band, seen);
    if (seen != index) jsh_check::fail($sformatf("IN_INDEX %0d with the stream stopped at %0d", seen, index));
  endtask

  task resume_stream();
    env.adc[band].enable = 1;
    start_checked_polling();
  endtask

  task write_grid(longint unsigned period, longint unsigned base);
    env.bus.write_ok(tic_reg(REG_TIC_PERIOD), 32'(period));
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    env.bus.write_ok(tic_reg(REG_TIC_BASE_HI), {16'b0, base[47:32]});
  endtask

  // TIC_COUNT against the TICs of the newest run below the stopped index
  task expect_tic_count(longint unsigned index, string what);
    jsh_tic_run run;
    run = env.model.bands[band].tic_runs[$];
    expect_reg(tic_reg(REG_TIC_COUNT), 32'(run.below(index)), what);
  endtask

  virtual task final_checks();
  endtask

  virtual task body();
    record_check = new(env);
    scenario_body();
    finish_checked();
    final_checks();
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask
endclass

// A channel whose lane still has to run the block of a passed TIC, then TIC_CTRL cleared (and
// in the restart test set again with a new grid). The channel must still latch the passed TIC.
class jsh_test_tic_clear extends jsh_tic_test;
  bit restart;
  longint unsigned period;
  // TIC numbers of the measurement records of each probe channel, in ring order
  int probes[$];
  longint unsigned probe_tics[int][$];
  longint unsigned want_tics[int][$];

  function new(string name = "tic_clear", bit restart = 0);
    super.new(name);
    this.restart = restart;
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    cfg.dump_records = 1;
    cfg.status_records = 1;
    cfg.watchdog_cycles = 8_000_000;
    plan_channels(2);
  endfunction

  function void inspect(jsh_record record);
    if (record.rtype() != REC_MEAS || !probe_tics.exists(record.channel())) return;
    probe_tics[record.channel()].push_back(longint'(record.words[1][63:32]));
  endfunction

  // Stop the stream with W two blocks past the block of a TIC of the running grid, start the
  // probe at W - 14 and clear TIC_CTRL at once. Returns W.
  task clear_behind_lane(int probe, longint unsigned tic, output longint unsigned writer);
    longint unsigned sample;
    longint unsigned index;
    sample = env.model.bands[band].tic_runs[$].sample(tic);
    index  = (sample / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES + BLANK_DELAY + $urandom_range(8, 220);
    stop_stream_at(index);
    writer = writer_of(index);
    expect_tic_count(index, $sformatf("TIC_COUNT with the stream stopped at %0d", index));

    probes.push_back(probe);
    probe_tics[probe] = {};
    want_tics[probe] = {tic};
    stage_cfg(band, 4 + probes.size(), MODE_OPEN);
    env.stage_block(writer - 14);
    expect_command(OP_START, probe, CMD_OK, $sformatf("start of channel %0d at W - 14 (W %0d)",
                                                      probe, writer));
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    expect_tic_count(index, "TIC_COUNT after the clear");
    $display("channel %0d started at block %0d, TIC %0d on sample %0d (block %0d), W %0d, TIC off",
             probe, writer - 14, tic, sample, sample / BLOCK_SAMPLES, writer);
  endtask

  // New grid one or two blocks past W while the probe's lane still has the passed TIC to run
  task restart_ahead(int probe, longint unsigned writer, int ahead);
    longint unsigned base;
    period = jsh_band_model::TIC_PERIOD_MIN + $urandom_range(0, 1500);
    base = (writer + ahead) * BLOCK_SAMPLES + $urandom_range(0, 255);
    write_grid(period, base);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    expect_reg(tic_reg(REG_TIC_COUNT), 0, "TIC_COUNT after the restart");
    want_tics[probe].push_back(0);
    want_tics[probe].push_back(1);
    stop_at(probe, (base + period) / BLOCK_SAMPLES + 1);
    $display("restart at W + %0d: TIC 0 on sample %0d, period %0d", ahead, base, period);
  endtask

  task scenario_body();
    longint unsigned writer;
    longint unsigned base;
    int probe = NUM_CHANNELS / 2 - 1;

    load_profile();
    period = jsh_band_model::TIC_PERIOD_MIN + $urandom_range(0, 1500);
    env.writer_block(band, writer);
    base = (writer + 4) * BLOCK_SAMPLES + $urandom_range(0, 255);
    write_grid(period, base);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);

    clear_behind_lane(probe, 2, writer);
    if (restart) restart_ahead(probe, writer, 1);
    else stop_at(probe, writer);
    // The lane catches up with W before the writer moves on
    #(20us);
    resume_stream();

    if (restart) begin
      clear_behind_lane(probe + 1, 1, writer);
      restart_ahead(probe + 1, writer, 2);
      #(20us);
      resume_stream();
    end
    run_ms(0.6);
  endtask

  task final_checks();
    foreach (probes[k]) begin
      int ch = probes[k];
      if (probe_tics[ch] != want_tics[ch])
        jsh_check::fail($sformatf("channel %0d: measurement records of TICs %p, expected %p", ch,
                                  probe_tics[ch], want_tics[ch]));
    end
  endtask
endclass

// Enabling a TIC whose base lies in the writer block, with the index up to 31 samples into the
// next block, so that the block of IN_INDEX is one past W
class jsh_test_tic_enable_edge extends jsh_tic_test;
  function new(string name = "tic_enable_edge");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    cfg.dump_records = 1;
    cfg.watchdog_cycles = 6_000_000;
    plan_channels(2);
  endfunction

  task scenario_body();
    longint unsigned index;
    longint unsigned writer;
    longint unsigned period;
    longint unsigned base;
    bit [31:0] refusal;
    bit [1:0] resp;

    load_profile();
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    run_ms(0.2);

    env.writer_block(band, writer);
    index = (writer + 6) * BLOCK_SAMPLES + $urandom_range(1, BLANK_DELAY - 1);
    stop_stream_at(index);
    writer = writer_of(index);
    period = jsh_band_model::TIC_PERIOD_MIN + $urandom_range(0, 1000);

    base = (writer - 1) * BLOCK_SAMPLES + $urandom_range(0, 255);
    write_grid(period, base);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_START_LATE, $sformatf(
                         "TIC at sample %0d in block W - 1 (IN_INDEX %0d, W %0d)", base, index, writer));
    expect_reg(tic_reg(REG_TIC_CTRL), 0, "TIC_CTRL after the refusal");

    base = writer * BLOCK_SAMPLES + $urandom_range(0, 255);
    write_grid(period, base);
    env.bus.write(tic_reg(REG_TIC_CTRL), 1, resp);
    if (resp != 2'b00) begin
      env.bus.read_ok(REG_REFUSAL, refusal);
      jsh_check::fail($sformatf("TIC at sample %0d in block W refused (IN_INDEX %0d, W %0d): REFUSAL 0x%08h",
                                base, index, writer, refusal));
    end else begin
      expect_reg(tic_reg(REG_TIC_CTRL), 1, "TIC_CTRL after the enable");
    end
    $display("IN_INDEX %0d, W %0d: TIC at sample %0d %s", index, writer, base,
             (resp == 2'b00) ? "accepted" : "refused");
    resume_stream();
    run_ms(0.8);
  endtask
endclass

// A TIC enabled with its base in block W but below the tap, which has already passed it. Word 5
// must still count the flagged samples below the TIC sample, and the next TIC the rest.
class jsh_test_tic_behind_tap extends jsh_tic_test;
  jsh_blanker_host host;

  function new(string name = "tic_behind_tap");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    cfg.dump_records = 1;
    cfg.watchdog_cycles = 6_000_000;
    cfg.bands[band].width = 4;
    cfg.bands[band].encoding = 1;
    cfg.bands[band].quantizer_scale = jsh_noise_scale(4);
    plan_channels(2);
  endfunction

  // A restart right after the first pass of a grid that itself followed a restart: the
  // lanes still need the TIC moved aside before, so the write gets BUSY
  task restart_busy();
    jsh_tic_run run;
    longint unsigned first;
    longint unsigned base;
    bit [31:0] count;

    run = env.model.bands[band].tic_runs[$];
    first = run.sample(0);
    base = ((first + 1 - BLANK_DELAY) / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES;
    while (env.monitor[band].count + 200 < first) #(1us);
    pause_polling();
    do env.bus.read_ok(tic_reg(REG_TIC_COUNT), count); while (count == 0);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_BUSY, "restart while the TIC moved aside is in view");
    start_checked_polling();
  endtask

  task scenario_body();
    jsh_pulse_train train;
    longint unsigned index;
    longint unsigned writer;
    longint unsigned tap;
    longint unsigned base;

    train = new(band, 1.0, 8.0, 30.0, 1.0, 20.0, 1.3e6);
    env.adc[band].add_pulses(train);
    host = new(this, band);
    host.stage(jsh_blanker_host::ctrl_word(4, 15, 16, 40), jsh_noise_mean(4));
    host.commit_ahead(2000);
    load_profile();
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    run_ms(0.3);

    // IN_INDEX and the tap both in block W, the base up to 200 samples behind the tap
    env.writer_block(band, writer);
    index = (writer + 6) * BLOCK_SAMPLES + BLANK_DELAY + $urandom_range(200, 220);
    stop_stream_at(index);
    writer = writer_of(index);
    tap = index - BLANK_DELAY;
    base = writer * BLOCK_SAMPLES + $urandom_range(0, 8);
    write_grid(jsh_band_model::TIC_PERIOD_MIN, base);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    env.model.bands[band].run_notch(tap);
    $display("TIC 0 on sample %0d, %0d samples behind the tap at %0d, %0d of them flagged", base,
             tap - base, tap, env.model.bands[band].blanker.flagged_below(tap) -
             env.model.bands[band].blanker.flagged_below(base));
    resume_stream();
    run_ms(0.8);
  endtask
endclass

// The ring's reset size and a 64-byte ring cannot hold an 8-word record and the free word, so
// the writer must not run on them. A 128-byte ring then takes every record or counts it.
class jsh_test_ring_min extends jsh_tic_test;
  localparam bit [39:0] BASE = 40'h12_3456_7000;

  function new(string name = "ring_min");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    cfg.dump_records = 1;
    cfg.status_records = 1;
    cfg.watchdog_cycles = 6_000_000;
    // No ring in the configuration, so RING_SIZE keeps its reset value
    cfg.ring_size = 0;
    cfg.ring_base = BASE;
    cfg.tic_ms = 0.25;
    plan_channels(2);
  endfunction

  // Either refused with BAD_ARG or accepted; returns whether it was accepted
  task try_ring_size(bit [31:0] size, output bit accepted);
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] previous;
    env.bus.read_ok(WIN_MEAS + REG_RING_SIZE, previous);
    clear_irq(IRQ_CMD_REFUSED);
    env.bus.write(WIN_MEAS + REG_RING_SIZE, size, resp);
    accepted = (resp == 2'b00);
    if (accepted) begin
      expect_reg(WIN_MEAS + REG_RING_SIZE, size, "RING_SIZE");
      return;
    end
    env.bus.read_ok(REG_REFUSAL, value);
    if (value[3:0] != CMD_BAD_ARG || value[31:16] != WIN_MEAS + REG_RING_SIZE)
      jsh_check::fail($sformatf("RING_SIZE = %0d: REFUSAL 0x%08h, expected BAD_ARG", size, value));
    expect_irq(IRQ_CMD_REFUSED, 1, "refused RING_SIZE");
    expect_reg(WIN_MEAS + REG_RING_SIZE, previous, "RING_SIZE after the refusal");
  endtask

  task scenario_body();
    bit accepted;
    bit [31:0] value;

    // Reset size: the writer enable is where the ring takes effect
    expect_reg(WIN_MEAS + REG_RING_SIZE, 0, "RING_SIZE after reset");
    env.bus.write_ok(WIN_MEAS + REG_RING_BASE_LO, BASE[31:0]);
    env.bus.write_ok(WIN_MEAS + REG_RING_BASE_HI, {24'b0, BASE[39:32]});
    expect_write_refused(WIN_MEAS + REG_MEAS_CTRL, 7, CMD_BAD_ARG, "writer enabled on the reset ring size");
    env.bus.read_ok(WIN_MEAS + REG_MEAS_CTRL, value);
    if (value[0]) begin
      jsh_check::fail("MEAS_CTRL reads the writer enabled on a ring of 0 bytes");
      env.bus.write_ok(WIN_MEAS + REG_MEAS_CTRL, 0);
    end

    // 64 bytes with channels running: refused at the size or at the enable
    load_profile();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    follow(0.2);
    try_ring_size(64, accepted);
    if (accepted) begin
      expect_write_refused(WIN_MEAS + REG_MEAS_CTRL, 7, CMD_BAD_ARG, "writer enabled on a 64-byte ring");
    end else begin
      expect_write_refused(WIN_MEAS + REG_MEAS_CTRL, 7, CMD_BAD_ARG,
                           "writer enabled after a refused 64-byte ring");
    end
    env.bus.read_ok(WIN_MEAS + REG_MEAS_CTRL, value);
    // A writer that runs anyway gets TIC records to hold
    if (value[0]) begin
      jsh_check::fail($sformatf("MEAS_CTRL reads 0x%0h with a ring below 128 bytes", value));
      env.enable_tic(band);
      follow(0.5);
      env.bus.write_ok(WIN_MEAS + REG_MEAS_CTRL, 0);
      env.bus.write_ok(env.tic_reg(band, REG_TIC_CTRL), 0);
    end
    follow(0.1);
    stop_all();

    // The smallest ring that holds a record still takes every record or counts it
    env.bus.write_ok(WIN_MEAS + REG_RING_SIZE, 128);
    env.bus.write_ok(WIN_MEAS + REG_RING_BASE_LO, BASE[31:0]);
    env.bus.write_ok(WIN_MEAS + REG_RING_BASE_HI, {24'b0, BASE[39:32]});
    cfg.ring_size = 128;
    env.ring.place(BASE, 128);
    env.bus.write_ok(WIN_MEAS + REG_MEAS_CTRL, 7);
    record_check.lossy = 1;
    env.enable_tic(band);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    run_ms(1.0);
  endtask

  // The model follows the stream without the ring reader, which has no ring yet
  task follow(real ms);
    longint unsigned index;
    longint unsigned target;
    target = env.monitor[band].count + longint'(ms * 1.0e-3 * cfg.bands[band].rate_hz);
    while (env.monitor[band].count < target) begin
      #(cfg.poll_ns * 1ns);
      index_now(band, index);
      env.model.advance();
    end
  endtask

  task stop_all();
    longint unsigned writer;
    env.writer_block(band, writer);
    foreach (cfg.plans[p]) stop_at(cfg.plans[p].ch, writer + 2);
    foreach (cfg.plans[p]) wait_idle(cfg.plans[p].ch);
    follow(0.05);
    foreach (cfg.plans[p])
      if (env.model.channels[cfg.plans[p].ch].running)
        jsh_check::fail($sformatf("channel %0d still runs in the model after its stop", cfg.plans[p].ch));
  endtask

  task final_checks();
    if (record_check.written < 10)
      jsh_check::fail($sformatf("only %0d records through the 128-byte ring", record_check.written));
  endtask
endclass

// TIC_CTRL cleared, a new grid written and the TIC enabled again 0 to 60 core cycles after
// TIC_COUNT steps, while the pass is still 32 samples from the tap. Each header of the old
// grid keeps its own blanked count, and a pulse train makes those counts nonzero. Each new
// grid starts 18 or 19 blocks on, so that the TIC moved aside by the restart before has left
// the lanes' range when the next restart comes. The last grid starts two blocks on, and a
// restart after its first pass must be refused with BUSY.
class jsh_test_tic_restart_pass extends jsh_blanker_test;
  localparam int BAND = 0;
  localparam int DELAY_STEP = 4;
  localparam int DELAY_MAX = 60;
  int zero_counts = 0;

  function new(string name = "tic_restart_pass");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    plan_channels(2);
    cfg.dump_records = 1;
    cfg.watchdog_cycles = 8_000_000;
    set_width(BAND, 4);
  endfunction

  virtual function void inspect(jsh_record record);
    super.inspect(record);
    if (record.rtype() == REC_TIC && record.words[5][31:0] == 0) zero_counts++;
  endfunction

  function bit [15:0] tic_reg(bit [15:0] offset);
    return env.tic_reg(BAND, offset);
  endfunction

  task restart_after_pass(int delay, bit near = 0);
    jsh_tic_run run;
    longint unsigned first;
    longint unsigned base;
    longint unsigned period;
    bit [31:0] count;

    run = env.model.bands[BAND].tic_runs[$];
    first = run.sample(0);
    base = ((first + 1 - BLANK_DELAY) / BLOCK_SAMPLES + (near ? 2 : $urandom_range(18, 19))) *
        BLOCK_SAMPLES + $urandom_range(0, 255);
    period = jsh_band_model::TIC_PERIOD_MIN + $urandom_range(0, 3000);

    while (env.monitor[BAND].count + 200 < first) #(1us);
    pause_polling();
    expect_reg(tic_reg(REG_TIC_COUNT), 0, "TIC_COUNT before TIC 0 of the new grid");
    do env.bus.read_ok(tic_reg(REG_TIC_COUNT), count); while (count == 0);
    repeat (delay) @(posedge env.core_vif.clk);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    env.bus.write_ok(tic_reg(REG_TIC_PERIOD), 32'(period));
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    start_checked_polling();
  endtask

  // A restart right after the first pass of a grid that itself followed a restart: the
  // lanes still need the TIC moved aside before, so the write gets BUSY
  task restart_busy();
    jsh_tic_run run;
    longint unsigned first;
    longint unsigned base;
    bit [31:0] count;

    run = env.model.bands[BAND].tic_runs[$];
    first = run.sample(0);
    base = ((first + 1 - BLANK_DELAY) / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES;
    while (env.monitor[BAND].count + 200 < first) #(1us);
    pause_polling();
    do env.bus.read_ok(tic_reg(REG_TIC_COUNT), count); while (count == 0);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_BUSY, "restart while the TIC moved aside is in view");
    start_checked_polling();
  endtask

  task scenario_body();
    jsh_pulse_train train;
    longint unsigned writer;
    longint unsigned base;
    train = new(BAND, 1.0, 8.0, 30.0, 1.0, 20.0, 1.3e6);
    env.adc[BAND].add_pulses(train);
    enable_blanker(BAND);
    load_profile();
    env.writer_block(BAND, writer);
    base = (writer + 12) * BLOCK_SAMPLES + $urandom_range(0, 255);
    env.bus.write_ok(tic_reg(REG_TIC_PERIOD), 32'(jsh_band_model::TIC_PERIOD_MIN));
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    env.bus.write_ok(tic_reg(REG_TIC_BASE_HI), {16'b0, base[47:32]});
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    for (int delay = 0; delay <= DELAY_MAX; delay += DELAY_STEP) restart_after_pass(delay);
    restart_after_pass(0, 1);
    restart_busy();
    run_ms(0.8);
    hosts[BAND].check_state("at the end");
    $display("%0d TIC records with no flagged sample in word 5", zero_counts);
  endtask
endclass

// Clears and restarts while a passed TIC still waits to be counted. Three open-loop channels
// run from block 5, and the first sequence starts on sample 2036. Each test lists the TICs
// that its sequences passed, and the ring must hold exactly those TIC records, in order.
virtual class jsh_tic_wait_test extends jsh_tic_test;
  localparam int CHANNELS = 3;
  localparam longint unsigned START_BLOCK = 5;
  localparam longint unsigned FIRST_BASE = 2036;
  localparam longint unsigned NEXT_PERIOD = 5120;

  longint unsigned want_numbers[$];
  longint unsigned want_samples[$];
  longint unsigned seen_numbers[$];
  longint unsigned seen_samples[$];
  // TIC numbers of each channel's measurement records, and those expected
  longint unsigned channel_numbers[CHANNELS][$];
  longint unsigned channel_want[$];

  function new(string name);
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    cfg.dump_records = 1;
    cfg.status_records = 1;
    cfg.watchdog_cycles = 8_000_000;
  endfunction

  function void inspect(jsh_record record);
    if (record.band() != band) return;
    if (record.rtype() == REC_TIC) begin
      seen_numbers.push_back(longint'(record.words[1][31:0]));
      seen_samples.push_back(longint'(record.words[4][47:0]));
    end else if (record.rtype() == REC_MEAS && record.channel() < CHANNELS) begin
      channel_numbers[record.channel()].push_back(longint'(record.words[1][63:32]));
    end
  endfunction

  // TICs 0 to count - 1 of a sequence, in ring order after those listed before
  function void expect_sequence(longint unsigned base, longint unsigned period, int count);
    for (int k = 0; k < count; k++) begin
      want_numbers.push_back(k);
      want_samples.push_back(base + k * period);
    end
  endfunction

  task begin_run(longint unsigned period);
    longint unsigned block;
    load_profile();
    env.writer_block(band, block);
    if (block + 1 >= START_BLOCK)
      jsh_check::fail($sformatf("IN_INDEX already in block %0d, too late for starts at block %0d", block,
                                START_BLOCK));
    write_grid(period, FIRST_BASE);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      stage_cfg(band, 3 + 4 * ch, MODE_OPEN);
      env.stage_block(START_BLOCK);
      expect_command(OP_START, ch, CMD_OK, $sformatf("start of channel %0d at block %0d", ch,
                                                     START_BLOCK));
    end
    start_checked_polling();
  endtask

  // Let a stopped stream on to an exact index
  task step_stream_to(longint unsigned index);
    env.adc[band].enable = 1;
    stop_stream_at(index);
  endtask

  task restart(longint unsigned base);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    write_grid(NEXT_PERIOD, base);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
  endtask

  task wait_tic_count(bit [31:0] want, string what);
    bit [31:0] count;
    for (int k = 0; k < 100; k++) begin
      env.bus.read_ok(tic_reg(REG_TIC_COUNT), count);
      if (count == want) return;
      #(1us);
    end
    jsh_check::fail($sformatf("%s: TIC_COUNT %0d, expected %0d", what, count, want));
  endtask

  function string listed(longint unsigned values[$]);
    string text = "";
    foreach (values[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", values[k])};
    return {"(", text, ")"};
  endfunction

  task final_checks();
    bit [31:0] dropped;
    env.bus.read_ok(WIN_MEAS + REG_REC_DROPPED, dropped);
    if (dropped != 0) jsh_check::fail($sformatf("REC_DROPPED %0d", dropped));
    if (seen_numbers != want_numbers || seen_samples != want_samples)
      jsh_check::fail($sformatf("band %0d TIC records: TICs %s on samples %s, expected TICs %s on %s",
                                band, listed(seen_numbers), listed(seen_samples),
                                listed(want_numbers), listed(want_samples)));
    foreach (channel_numbers[ch])
      if (channel_numbers[ch] != channel_want)
        jsh_check::fail($sformatf("channel %0d: measurement records of TICs %s, expected %s", ch,
                                  listed(channel_numbers[ch]), listed(channel_want)));
  endtask
endclass

// TIC 1 of the first sequence (sample 6644) is passed and its header waits for the tap when
// the sequence is restarted on sample 6658. The new TIC 0 is passed 14 samples on, and the
// sequence is cleared while its restart still waits. TIC 0 must then be counted after the
// clear, with its header and a measurement record from each channel.
class jsh_test_tic_clear_at_tap extends jsh_tic_wait_test;
  localparam longint unsigned PERIOD = 4608;
  localparam longint unsigned SECOND_BASE = 6658;

  function new(string name = "tic_clear_at_tap");
    super.new(name);
  endfunction

  task scenario_body();
    begin_run(PERIOD);
    stop_stream_at(6645);
    expect_reg(tic_reg(REG_TIC_COUNT), 2, "TIC_COUNT with TIC 1 passed");
    restart(SECOND_BASE);
    expect_sequence(FIRST_BASE, PERIOD, 2);

    step_stream_to(SECOND_BASE + 1);
    expect_reg(tic_reg(REG_TIC_COUNT), 0, "TIC_COUNT with TIC 0 passed and the restart at the tap");
    repeat (500) @(posedge env.core_vif.clk);
    expect_reg(tic_reg(REG_TIC_COUNT), 0, "TIC_COUNT 500 cycles later");
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    expect_reg(tic_reg(REG_TIC_COUNT), 0, "TIC_COUNT right after the clear");
    expect_sequence(SECOND_BASE, NEXT_PERIOD, 1);
    channel_want = want_numbers;

    resume_stream();
    stop_stream_at(SECOND_BASE + 1 + 4000);
    expect_reg(tic_reg(REG_TIC_COUNT), 1, "TIC_COUNT once the tap has passed TIC 0");
    resume_stream();
    run_ms(0.1);
  endtask
endclass

// As tic_clear_at_tap with TIC 2 (sample 11252, block 43) passed at the restart. A second
// restart while the new TIC 0 waits at the tap must get BUSY, and START_LATE for a base in
// the block of that TIC. TIC 2 then stays in view up to block 59 of the sample index, so a
// restart gets BUSY there and is accepted in block 60.
class jsh_test_tic_restart_twice extends jsh_tic_wait_test;
  localparam longint unsigned PERIOD = 4608;
  localparam longint unsigned SECOND_BASE = 11266;
  localparam longint unsigned THIRD_BASE = 61 * BLOCK_SAMPLES + 2;

  function new(string name = "tic_restart_twice");
    super.new(name);
  endfunction

  task scenario_body();
    longint unsigned base;

    begin_run(PERIOD);
    stop_stream_at(11253);
    expect_reg(tic_reg(REG_TIC_COUNT), 3, "TIC_COUNT with TIC 2 passed");
    restart(SECOND_BASE);
    expect_sequence(FIRST_BASE, PERIOD, 3);

    step_stream_to(SECOND_BASE + 3);
    expect_reg(tic_reg(REG_TIC_COUNT), 0, "TIC_COUNT with TIC 0 passed and the restart at the tap");
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    expect_sequence(SECOND_BASE, NEXT_PERIOD, 1);
    base = SECOND_BASE + 256;
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_BUSY, $sformatf(
                         "restart on sample %0d with TIC 0 still to count", base));
    base = SECOND_BASE + 134;
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_START_LATE, $sformatf(
                         "restart on sample %0d, in the block of TIC 0 still to count", base));
    expect_reg(tic_reg(REG_TIC_CTRL), 0, "TIC_CTRL after the refusals");

    resume_stream();
    stop_stream_at(59 * BLOCK_SAMPLES + 100);
    expect_reg(tic_reg(REG_TIC_COUNT), 1, "TIC_COUNT once the tap has passed TIC 0");
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), THIRD_BASE[31:0]);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_BUSY,
                         "restart with TIC 2 of the first sequence in view (IN_INDEX in block 59)");
    step_stream_to(60 * BLOCK_SAMPLES + 100);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);

    resume_stream();
    stop_stream_at(THIRD_BASE + 4000);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    expect_sequence(THIRD_BASE, NEXT_PERIOD, 1);
    channel_want = want_numbers;
    resume_stream();
    wait_tic_count(1, "third sequence after its clear");
    run_ms(0.1);
  endtask
endclass

// An overrun moves the sample index past TICs 2 to 13 in one step, and TIC_CTRL is cleared
// (and TIC_PERIOD changed) before the tap reaches the jump. A restart must then get BUSY, and
// every TIC passed in the jump must still get its TIC record. The channels stop on INPUT_LOST
// before the dropped blocks, so they have records of TICs 0 and 1 only.
class jsh_test_tic_clear_jump extends jsh_tic_wait_test;
  localparam longint unsigned PERIOD = 4382;
  localparam int LAST_JUMPED = 13;

  function new(string name = "tic_clear_jump");
    super.new(name);
  endfunction

  function void setup();
    super.setup();
    band = NUM_BANDS - 1;
    cfg.bands[band].used = 1;
    cfg.watchdog_cycles = 10_000_000;
    expect_overrun[band] = 0;
  endfunction

  // The core side held while the ADC side runs at 500 MHz up to an index, so that the next
  // sample after the release carries every drop in one report
  task hold_stream_to(longint unsigned index);
    real half_period;
    half_period = env.adc_vif[band].half_period;
    env.adc_vif[band].hold_fifo = 1;
    env.adc_vif[band].half_period = 1.0;
    env.adc[band].enable = 1;
    while (env.adc[band].driven < index) @(negedge env.adc_vif[band].clk);
    env.adc[band].enable = 0;
    env.adc_vif[band].half_period = half_period;
    #(1us);
    env.adc_vif[band].hold_fifo = 0;
    #(4us);
  endtask

  task scenario_body();
    longint unsigned first_jumped;
    longint unsigned last_jumped;
    longint unsigned index_before;
    longint unsigned index;
    longint unsigned base;
    bit [31:0] status;
    bit [7:0] old_gen;

    first_jumped = FIRST_BASE + 2 * PERIOD;
    last_jumped = FIRST_BASE + LAST_JUMPED * PERIOD;
    index_before = first_jumped - 200;

    // The design stops the channels on its own, up to 15 blocks below the writer
    env.model.lag_blocks = 15;
    begin_run(PERIOD);
    stop_stream_at(index_before);
    expect_reg(tic_reg(REG_TIC_COUNT), 2, "TIC_COUNT with TIC 1 passed");
    // Records of TICs 0 and 1 are taken with the old generation
    poll_once();
    old_gen = env.model.bands[band].tbgen;
    clear_irq(IRQ_TIMEBASE_B0 + band);
    clear_irq(IRQ_CH_ERROR_STOP);

    // Whatever the FIFO held is written before the jump, and one report carries every drop
    hold_stream_to(last_jumped + 300);
    index_now(band, index);
    if (index > first_jumped)
      jsh_check::fail($sformatf("IN_INDEX %0d before the jump, past TIC 2 on sample %0d", index,
                                first_jumped));
    expect_dropped[band] = longint'(last_jumped + 300 - index);
    step_stream_to(last_jumped + 308);
    expect_reg(tic_reg(REG_TIC_COUNT), 3, "TIC_COUNT right after the jump over TICs 2 to 13");
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 0);
    env.bus.write_ok(tic_reg(REG_TIC_PERIOD), 32'(PERIOD + 618));
    expect_reg(tic_reg(REG_TIC_COUNT), 3, "TIC_COUNT right after the clear");
    expect_sequence(FIRST_BASE, PERIOD, LAST_JUMPED + 1);

    // The band's first restart, so only the TICs still to count can refuse it
    base = (last_jumped / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES + 10;
    env.bus.write_ok(tic_reg(REG_TIC_BASE_LO), base[31:0]);
    expect_write_refused(tic_reg(REG_TIC_CTRL), 1, CMD_BUSY, $sformatf(
                         "restart on sample %0d with TICs 3 to %0d still to count", base, LAST_JUMPED));
    channel_want = {0, 1};

    adopt_error_stops(band, STOP_INPUT_LOST, index_before);
    env.model.lag_blocks = 0;
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[0] != 1) jsh_check::fail("overrun flag not set");
    if (status[15:8] == old_gen) jsh_check::fail("time-base generation unchanged by the overrun");
    env.model.bands[band].tbgen = status[15:8];
    record_check.open_tbgen_window(band, index_before, env.monitor[band].count + 4 * BLOCK_SAMPLES, old_gen);
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "time base broken");
    expect_irq(IRQ_CH_ERROR_STOP, 1, "channels stopped on lost input");
    env.bus.write_ok(env.input_reg(band, REG_IN_STATUS), 1);

    resume_stream();
    wait_tic_count(LAST_JUMPED + 1, "after the clear, once the tap has passed the jump");
    run_ms(0.2);
  endtask
endclass

function automatic jsh_test jsh_make_tic_test(string name);
  case (name)
    "tic_clear": begin
      jsh_test_tic_clear test = new();
      return test;
    end
    "tic_restart": begin
      jsh_test_tic_clear test = new(name, 1);
      return test;
    end
    "tic_enable_edge": begin
      jsh_test_tic_enable_edge test = new();
      return test;
    end
    "tic_behind_tap": begin
      jsh_test_tic_behind_tap test = new();
      return test;
    end
    "ring_min": begin
      jsh_test_ring_min test = new();
      return test;
    end
    "tic_restart_pass": begin
      jsh_test_tic_restart_pass test = new();
      return test;
    end
    "tic_clear_at_tap": begin
      jsh_test_tic_clear_at_tap test = new();
      return test;
    end
    "tic_restart_twice": begin
      jsh_test_tic_restart_twice test = new();
      return test;
    end
    "tic_clear_jump": begin
      jsh_test_tic_clear_jump test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
