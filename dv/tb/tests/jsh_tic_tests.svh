// TIC sequence and record ring: clears and restarts with lanes behind, enables at the writer
// block, restarts next to a pass and rings too small for a record

// Helpers for tests that stop the ADC stream at an exact sample index, so that W stays put
// while commands and TIC writes are judged
virtual class jsh_tic_test extends jsh_error_test;
  localparam int BAND = 0;

  function new(string name);
    super.new(name);
  endfunction

  function longint unsigned writer_of(longint unsigned index);
    return (index - BLANK_DELAY) / BLOCK_SAMPLES;
  endfunction

  function bit [15:0] tic_reg(bit [15:0] offset);
    return env.tic_reg(BAND, offset);
  endfunction

  // Polling stays on until the stream is close to the index, and is off when this returns
  task stop_stream_at(longint unsigned index);
    longint unsigned seen;
    while (env.adc[BAND].driven + 400 < index) #(1us);
    pause_polling();
    while (env.adc[BAND].driven < index) @(negedge env.adc_vif[BAND].clk);
    env.adc[BAND].enable = 0;
    if (env.adc[BAND].driven != index)
      jsh_check::fail($sformatf("stream stopped at %0d samples, asked for %0d", env.adc[BAND].driven,
                                index));
    #(4us);
    index_now(BAND, seen);
    if (seen != index) jsh_check::fail($sformatf("IN_INDEX %0d with the stream stopped at %0d", seen, index));
  endtask

  task resume_stream();
    env.adc[BAND].enable = 1;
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
    run = env.model.bands[BAND].tic_runs[$];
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
    sample = env.model.bands[BAND].tic_runs[$].sample(tic);
    index  = (sample / BLOCK_SAMPLES + 2) * BLOCK_SAMPLES + BLANK_DELAY + $urandom_range(8, 220);
    stop_stream_at(index);
    writer = writer_of(index);
    expect_tic_count(index, $sformatf("TIC_COUNT with the stream stopped at %0d", index));

    probes.push_back(probe);
    probe_tics[probe] = {};
    want_tics[probe] = {tic};
    stage_cfg(BAND, 4 + probes.size(), MODE_OPEN);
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
    env.writer_block(BAND, writer);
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

    env.writer_block(BAND, writer);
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
    cfg.bands[BAND].width = 4;
    cfg.bands[BAND].encoding = 1;
    cfg.bands[BAND].quantizer_scale = jsh_noise_scale(4);
    plan_channels(2);
  endfunction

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
    longint unsigned index;
    longint unsigned writer;
    longint unsigned tap;
    longint unsigned base;

    train = new(BAND, 1.0, 8.0, 30.0, 1.0, 20.0, 1.3e6);
    env.adc[BAND].add_pulses(train);
    host = new(this, BAND);
    host.stage(jsh_blanker_host::ctrl_word(4, 15, 16, 40), jsh_noise_mean(4));
    host.commit_ahead(2000);
    load_profile();
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    run_ms(0.3);

    // IN_INDEX and the tap both in block W, the base up to 200 samples behind the tap
    env.writer_block(BAND, writer);
    index = (writer + 6) * BLOCK_SAMPLES + BLANK_DELAY + $urandom_range(200, 220);
    stop_stream_at(index);
    writer = writer_of(index);
    tap = index - BLANK_DELAY;
    base = writer * BLOCK_SAMPLES + $urandom_range(0, 8);
    write_grid(jsh_band_model::TIC_PERIOD_MIN, base);
    env.bus.write_ok(tic_reg(REG_TIC_CTRL), 1);
    env.model.bands[BAND].run_notch(tap);
    $display("TIC 0 on sample %0d, %0d samples behind the tap at %0d, %0d of them flagged", base,
             tap - base, tap, env.model.bands[BAND].blanker.flagged_below(tap) -
             env.model.bands[BAND].blanker.flagged_below(base));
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
      env.enable_tic(BAND);
      follow(0.5);
      env.bus.write_ok(WIN_MEAS + REG_MEAS_CTRL, 0);
      env.bus.write_ok(env.tic_reg(BAND, REG_TIC_CTRL), 0);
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
    env.enable_tic(BAND);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    run_ms(1.0);
  endtask

  // The model follows the stream without the ring reader, which has no ring yet
  task follow(real ms);
    longint unsigned index;
    longint unsigned target;
    target = env.monitor[BAND].count + longint'(ms * 1.0e-3 * cfg.bands[BAND].rate_hz);
    while (env.monitor[BAND].count < target) begin
      #(cfg.poll_ns * 1ns);
      index_now(BAND, index);
      env.model.advance();
    end
  endtask

  task stop_all();
    longint unsigned writer;
    env.writer_block(BAND, writer);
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
    default: return null;
  endcase
endfunction
