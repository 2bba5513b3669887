// Use case 4: string time from sample-level or dump-level dumps, against the model and the truth
module automatic tb_meander_uc4;
  import jsh_pkg::*;
  import jsh_model_pkg::*;
  import jsh_unit_tb_pkg::*;

  `include "uc4_truth.svh"

  logic i_clk = 0;
  logic i_rst_n = 0;
  jsh_reg_if reg_bus (.clk(i_clk));
  logic i_cev_valid;
  chain_event_t i_cev;
  logic o_cev_ready;
  logic o_cev_valid;
  chain_event_t o_cev;
  logic i_cev_ready;
  logic o_sym_valid;
  sym_switch_t o_sym;
  logic o_irq_overflow;

  always #1.5 i_clk = ~i_clk;

  jsh_meander dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (reg_bus.req),
      .o_reg_rsp     (reg_bus.rsp),
      .i_cev_valid   (i_cev_valid),
      .i_cev         (i_cev),
      .o_cev_ready   (o_cev_ready),
      .o_cev_valid   (o_cev_valid),
      .o_cev         (o_cev),
      .i_cev_ready   (i_cev_ready),
      .o_sym_valid   (o_sym_valid),
      .o_sym         (o_sym),
      .o_irq_overflow(o_irq_overflow)
  );

  localparam int SAMPLES_PER_MS = 8000;
  localparam int CHUNK = 1000;

  // One run of one channel and what the truth says of it
  class uc4_run;
    uc4_sat sat;
    int ch;
    bit [GEN_W-1:0] gen;
    longint offset;
    longint last_epoch = 0;
    longint sync_epoch = -1;
    longint switch_epoch = -1;
    int marks_found = 0;
    int marks_locked = 0;
    int marks_false = 0;
    int marks_expected = 0;
    int marks_missed = 0;
    int symbols_locked = 0;
    int symbol_errors = 0;
    int bits_checked = 0;
    int bit_errors = 0;
    int pairing_errors = 0;
    longint found_epochs[$];
    bit lost = 0;
    bit passive = 0;
    bit had_lock = 0;
    int lock_drops = 0;
    int locked_after_wrap = 0;

    // Sync intervals in which marks are expected, and returns to bit sync
    longint track_start = -1;
    longint track_from[$];
    longint track_to[$];
    bit held_true = 0;
    int returns = 0;
    int false_returns = 0;
    int unlocked = 0;
    bit phase_locks[$];
  endclass

  // Settings of the test
  string test_name;
  int seed;
  int signal_ms;
  string truth_path;
  int tolerance = -1;
  int restart_ms = -1;
  int ready_pct = 70;
  int coast_pct = 0;
  int lost_ms = -1;
  int cal_sat = -1;
  bit no_poll = 0;
  bit model_only = 0;
  bit dump_level = 0;
  bit hold_lock = 0;
  bit lock_at_wrap = 0;
  bit must_lock = 0;
  int returns_expected = 0;
  int return_cause = -1;
  int jump_ms = -1;
  int jump = 5;
  longint jump_epochs[int];
  int phase_lock_ms = 0;
  int phase_lock_drop_pct = 0;
  real dump_sigma = 20000.0;
  real jitter_rad = 0.1;
  bit [31:0] epoch_base = 0;
  bit abort_drive = 0;
  int overflow_pulses = 0;

  jsh_mtm_model model;
  uc4_truth truth;
  jsh_band_model band;
  jsh_channel_model channels[NUM_CHANNELS];
  jsh_loop_regs loop_regs;
  uc4_run runs[$];
  uc4_run current[int];

  chain_event_t drive_queue[$];
  int entry_events[$];
  int events_in = 0;
  chain_event_t expect_queue[$];
  bit expect_switch[$];
  sym_switch_t expect_switch_value[$];
  int events_driven = 0;
  int events_out = 0;
  int switches_seen = 0;
  int entries_read = 0;
  bit generating = 1;

  // Register bus, shared by the FIFO poller and the main sequence, requests driven from the
  // rising edge
  jsh_reg_driver bus = new(reg_bus, WIN_MTM);

  initial begin
    bus.drive_on_falling = 0;
    bus.edge_first = 1;
  end

  task automatic reg_write_checked(bit [15:0] offset, bit [31:0] data);
    reg_rsp_t rsp;
    bit want_error;
    bit want_refused;
    jsh_mtm_window::write(model, offset, data, want_error, want_refused);
    bus.write(offset, data, rsp);
    jsh_check::expect_equal({rsp.error, rsp.refused}, {want_error, want_refused}, $sformatf(
                            "response to the write of 0x%08h at 0x%03h", data, offset));
    if (want_refused) jsh_check::expect_equal(rsp.rdata[3:0], CMD_WRITE_LOCKED, "refusal code");
  endtask

  task automatic reg_read_checked(bit [15:0] offset, bit [31:0] want, string what);
    bit [31:0] rdata;
    reg_rsp_t rsp;
    bus.read(offset, rdata, rsp);
    jsh_check::expect_equal(rsp.error, 0, {what, " read error"});
    jsh_check::expect_equal(rdata, want, what);
  endtask

  // Pops the FIFO until it reads 0
  task automatic drain_fifo();
    bit [31:0] rdata;
    reg_rsp_t rsp;
    int seen_before;
    bit [31:0] entry;
    int entry_event;
    forever begin
      seen_before = events_out;
      bus.read(REG_MTM_FIFO, rdata, rsp);
      jsh_check::expect_equal(rsp.error, 0, "MTM_FIFO read error");
      if (rdata == 0) begin
        if (model.fifo.size() > 0 && entry_events[0] <= seen_before)
          jsh_check::fail($sformatf(
                          "MTM_FIFO read 0 while the entry 0x%08h of a forwarded event is waiting",
                          model.fifo[0]));
        return;
      end
      if (model.fifo.size() == 0) begin
        jsh_check::fail($sformatf("MTM_FIFO gave 0x%08h, the model has no entry", rdata));
        return;
      end
      entry = model.fifo.pop_front();
      entry_event = entry_events.pop_front();
      entries_read++;
      jsh_check::expect_equal(rdata, entry, $sformatf("FIFO entry %0d", entries_read));
      if (entry_event > events_out + 1)
        jsh_check::fail($sformatf("FIFO entry 0x%08h came before its event", rdata));
    end
  endtask

  // Event queueing, with the model's verdict
  function void queue_event(chain_event_t in_event);
    jsh_mtm_outcome outcome;
    int level;
    drive_queue.push_back(in_event);
    level = model.fifo.size();
    outcome = model.take(in_event);
    if (!outcome.forwarded) return;
    events_in++;
    if (model.fifo.size() > level) entry_events.push_back(events_in);
    expect_queue.push_back(outcome.cev);
    expect_switch.push_back(outcome.switched);
    expect_switch_value.push_back(outcome.switch_out);
    if (in_event.ev.kind == EV_DUMP) judge_dump(in_event, outcome);
  endfunction

  function chain_event_t base_event(jsh_channel_model channel, ev_kind_e kind);
    chain_event_t ce;
    ce = '0;
    ce.ev.kind = kind;
    ce.ev.ch = CH_W'(channel.ch);
    ce.ev.gen = channel.gen;
    ce.ev.band = channel.band;
    ce.ev.slot = SLOT_IDX_W'(channel.slot);
    ce.ev.mode = ch_mode_e'(channel.mode);
    if (cal_sat >= 0 && channel.ch == channel_of(cal_sat)) ce.ev.mode = MODE_CAL;
    ce.ev.profile = PROFILE_W'(channel.profile);
    return ce;
  endfunction

  function void loop_annotation(jsh_channel_model channel, ref chain_event_t ce);
    ce.loop.state = trk_state_e'(channel.loop.state);
    ce.loop.phase_lock = channel.loop.phase_lock;
    ce.loop.freq_lock = channel.loop.freq_lock;
    ce.loop.code_lock = channel.loop.code_lock;
    ce.loop.coasted = 0;
    ce.loop.cn0 = CN0_W'(channel.loop.cn0);
    ce.loop.doppler = 32'(channel.loop.doppler);
    ce.loop.coh_ms = 4'(channel.loop.coh_len);
  endfunction

  // A dump record of the channel model as a chain event
  function chain_event_t dump_event(jsh_channel_model channel, jsh_record record);
    chain_event_t ce;
    corr_acc_t acc;
    ce = base_event(channel, EV_DUMP);
    ce.ev.epoch = record.words[1][63:32] + epoch_base;
    ce.ev.sample = record.words[2][47:0];
    acc.e_i = record.words[3][59:32];
    acc.e_q = record.words[3][27:0];
    acc.p_i = record.words[4][59:32];
    acc.p_q = record.words[4][27:0];
    acc.l_i = record.words[5][59:32];
    acc.l_q = record.words[5][27:0];
    acc.n_i = record.words[6][59:32];
    acc.n_q = record.words[6][27:0];
    acc.h_i = record.words[7][59:32];
    acc.h_q = record.words[7][27:0];
    ce.ev.payload = acc;
    loop_annotation(channel, ce);
    ce.loop.coasted = ($urandom_range(0, 99) < coast_pct);
    if (lost_ms >= 0 && channel.ch == channel_of(1) && ce.ev.sample >= longint'(lost_ms) * SAMPLES_PER_MS)
      ce.loop.state = TRK_LOST;
    return ce;
  endfunction

  // Truth verdicts fail the run unless only the model comparison is asked for
  function void truth_fail(string text);
    if (model_only) $display("truth: %s", text);
    else jsh_check::fail(text);
  endfunction

  // Truth checks of one dump of the model
  function void judge_dump(chain_event_t in_event, jsh_mtm_outcome outcome);
    chain_event_t out_event = outcome.cev;
    bit switch_valid = outcome.switched;
    sym_switch_t switch_out = outcome.switch_out;
    uc4_run run;
    longint k;
    longint truth_epochs[$];
    longint good_epochs[$];
    int i;
    int position;
    bit [31:0] entry;
    bit found_true;
    bit cause;
    if (!current.exists(int'(in_event.ev.ch))) return;
    run = current[int'(in_event.ev.ch)];
    if (run.gen != in_event.ev.gen || run.lost) return;
    if (run.passive) begin
      if (switch_valid || out_event.mtm != 0)
        jsh_check::fail($sformatf("ch %0d: calibration channel with a switch or annotation", run.ch));
      return;
    end
    if (in_event.loop.state == TRK_LOST) begin
      run.lost = 1;
      return;
    end
    k = longint'(32'(in_event.ev.epoch - epoch_base));
    run.last_epoch = k;
    run.phase_locks.push_back(in_event.loop.phase_lock);
    if (run.phase_locks.size() > 10) void'(run.phase_locks.pop_front());

    if (outcome.entry_valid) begin
      entry = outcome.entry;
      if (entry[28] != (run.phase_locks.size() == 10 && !(0 inside {run.phase_locks})))
        jsh_check::fail($sformatf("ch %0d epoch %0d: entry phase lock %0d against the ten dumps",
                                  run.ch, k, entry[28]));
      run.unlocked = entry[27] ? 0 : run.unlocked + 1;
      i = run.sat.symbol_of_epoch(run.offset + k - 10);
      if (entry[27]) begin
        run.symbols_locked++;
        if (entry[24] != run.sat.symbol_at(i)) run.symbol_errors++;
        position = (run.sat.symbol_in_string + i - 1) % 200;
        if (entry[25] && position < 170 && i >= 1) begin
          run.bits_checked++;
          if (position % 2 != 0) run.pairing_errors++;
          else if (entry[26] != run.sat.symbol_at(i - 1)) run.bit_errors++;
        end
      end
    end

    if (switch_valid && switch_out.sync) begin
      if (run.sync_epoch < 0) run.sync_epoch = k;
      run.switch_epoch = longint'(switch_out.epoch);
      run.held_true = held_phase_true(run);
      run.unlocked = 0;
      if (run.track_start < 0) run.track_start = k;
      if (!run.held_true)
        truth_fail($sformatf("ch %0d: switch epoch %0d, truth symbol phase %0d", run.ch,
                             switch_out.epoch, run.sat.phase(run.offset)));
    end

    // A return on a wrong phase or at the string limit ends the interval in which marks are
    // expected. A return on the true phase is false, and its gap still counts.
    if (switch_valid && !switch_out.sync) begin
      cause = model.channels[int'(in_event.ev.ch)].cause;
      run.returns++;
      if (return_cause >= 0 && cause != return_cause)
        jsh_check::fail($sformatf("ch %0d epoch %0d: return with cause %0d", run.ch, k, cause));
      if (cause && run.unlocked != 1000)
        jsh_check::fail($sformatf("ch %0d epoch %0d: string limit after %0d unlocked symbols",
                                  run.ch, k, run.unlocked));
      if (!cause && run.held_true) begin
        run.false_returns++;
        truth_fail($sformatf("ch %0d: return to bit sync at epoch %0d on the true phase", run.ch,
                             k));
      end else if (run.track_start >= 0) begin
        run.track_from.push_back(run.track_start);
        run.track_to.push_back(k);
        run.track_start = -1;
      end
      run.held_true = 0;
      run.unlocked = 0;
    end

    if (out_event.mtm.string_epoch) begin
      run.sat.string_epochs(model.settings.mark[4:0], model.settings.pattern[29:0], truth_epochs,
                            good_epochs);
      found_true = 0;
      foreach (good_epochs[n]) if (good_epochs[n] - run.offset == k) found_true = 1;
      if (found_true && out_event.mtm.polarity == run.sat.polarity()) begin
        run.marks_found++;
        if (out_event.mtm.string_lock) run.marks_locked++;
        run.found_epochs.push_back(k);
      end else begin
        run.marks_false++;
        truth_fail($sformatf("ch %0d: false string epoch at epoch %0d, polarity %0d",
                                  run.ch, k, out_event.mtm.polarity));
      end
    end

    if (lock_at_wrap && in_event.ev.epoch == 0 && !out_event.mtm.string_lock)
      jsh_check::fail($sformatf("ch %0d: no string lock at the epoch wrap", run.ch));
    if (in_event.ev.epoch < epoch_base && out_event.mtm.string_epoch && out_event.mtm.string_lock)
      run.locked_after_wrap++;

    if (out_event.mtm.string_lock) run.had_lock = 1;
    else if (run.had_lock && !out_event.mtm.string_lock) begin
      run.had_lock = 0;
      run.lock_drops++;
      if (hold_lock)
        jsh_check::fail($sformatf("ch %0d: string lock dropped at epoch %0d", run.ch, k));
    end

  endfunction

  function bit held_phase_true(uc4_run run);
    return (32'(run.switch_epoch - epoch_base) + 1) % 10 == run.sat.phase(run.offset);
  endfunction

  // Expected string epochs of a finished run: every good mark whose symbols all follow a sync
  // dump within one sync interval
  function void close_run(uc4_run run);
    longint truth_epochs[$];
    longint good_epochs[$];
    longint k;
    bit found;
    bit tracked;
    if (run.passive) return;
    if (run.track_start >= 0) begin
      run.track_from.push_back(run.track_start);
      run.track_to.push_back(run.last_epoch + 1);
      run.track_start = -1;
    end
    run.sat.string_epochs(model.settings.mark[4:0], model.settings.pattern[29:0], truth_epochs,
                          good_epochs);
    foreach (good_epochs[n]) begin
      k = good_epochs[n] - run.offset;
      tracked = 0;
      foreach (run.track_from[t]) if (k - 300 >= run.track_from[t] && k < run.track_to[t]) tracked = 1;
      if (!tracked) continue;
      run.marks_expected++;
      found = 0;
      foreach (run.found_epochs[m]) if (run.found_epochs[m] == k) found = 1;
      if (!found) begin
        run.marks_missed++;
        truth_fail($sformatf("ch %0d: string epoch at epoch %0d missed", run.ch, k));
      end
    end
  endfunction

  // Channel starts, on the truth words
  function void start_channel(uc4_sat sat, int ch, longint unsigned block, longint truth_epoch,
                              int chip, bit [31:0] code_frac, bit [63:0] carr);
    jsh_channel_model channel = channels[ch];
    uc4_run run = new();
    bit [31:0] doppler;
    bit [31:0] code_corr;
    bit [31:0] carr_word;
    bit [31:0] code_word;
    chain_event_t ce;
    doppler = 32'(longint'($floor(sat.doppler_hz / truth.rate_hz * 4294967296.0 + 0.5)));
    code_corr = 32'(longint'($floor(
        sat.doppler_hz * 511.0e3 / 1602.0e6 / truth.rate_hz * 4294967296.0 + 0.5)));
    carr_word = jsh_math::carrier_word(band.slot_carrier(sat.slot + 7), doppler);
    code_word = jsh_math::code_word(band.chip_rate, 0, doppler, code_corr);
    if (block == 0) begin
      truth.set_words(sat, carr_word, code_word);
      chip = sat.chip;
      code_frac = sat.code_frac;
      carr = 0;
    end
    channel.start(0, sat.slot + 7, MODE_OPEN, $urandom_range(0, 3), 16'h4000, block, doppler,
                  code_corr, carr_word, code_word, chip, code_frac, carr[31:0]);
    run.sat = sat;
    run.ch = ch;
    run.gen = channel.gen;
    run.offset = truth_epoch;
    run.passive = (cal_sat >= 0 && ch == channel_of(cal_sat));
    runs.push_back(run);
    current[ch] = run;
    ce = base_event(channel, EV_START);
    ce.ev.sample = block * BLOCK_SAMPLES;
    ce.loop.state = TRK_PULL_IN;
    queue_event(ce);
  endfunction

  function int channel_of(int index);
    return (5 * index + 1) % NUM_CHANNELS;
  endfunction

  // Channel runs over the samples of one millisecond, one event per dump
  function void run_channels(longint unsigned upto);
    jsh_channel_model channel;
    jsh_record record;
    chain_event_t ce;
    foreach (truth.sats[k]) begin
      channel = channels[channel_of(k)];
      for (longint unsigned limit = upto - SAMPLES_PER_MS + CHUNK; limit <= upto; limit += CHUNK)
      begin
        channel.run_to(limit);
        while (channel.expected.size() > 0) begin
          record = channel.expected.pop_front();
          queue_event(dump_event(channel, record));
        end
      end
      if ((upto / SAMPLES_PER_MS) % 100 == 0) begin
        ce = base_event(channel, EV_LATCH);
        ce.ev.sample = upto;
        ce.ev.epoch = channel.epoch + epoch_base;
        loop_annotation(channel, ce);
        queue_event(ce);
      end
    end
  endfunction

  // Dump-level source: one dump per satellite and ms straight from the truth symbols
  function void run_dumps(longint k);
    jsh_channel_model channel;
    uc4_run run;
    chain_event_t ce;
    corr_acc_t acc;
    longint p_i;
    longint p_q;
    foreach (truth.sats[n]) begin
      channel = channels[channel_of(n)];
      if (jump_epochs.exists(n) && k == jump_epochs[n]) jump_timing(n);
      run = current[channel_of(n)];
      truth.prompt(truth.sats[n], run.offset + k - 1, dump_sigma, jitter_rad, p_i, p_q);
      acc = '0;
      acc.p_i = ACC_W'(p_i);
      acc.p_q = ACC_W'(p_q);
      acc.n_i = ACC_W'(longint'($floor(dump_sigma * truth.gauss() + 0.5)));
      acc.n_q = ACC_W'(longint'($floor(dump_sigma * truth.gauss() + 0.5)));
      ce = base_event(channel, EV_DUMP);
      ce.ev.epoch = EPOCH_W'(k) + epoch_base;
      ce.ev.sample = SAMPLE_IDX_W'(k * SAMPLES_PER_MS);
      ce.ev.payload = acc;
      ce.loop.state = TRK_PLL;
      ce.loop.phase_lock = k > phase_lock_ms && $urandom_range(0, 99) >= phase_lock_drop_pct;
      ce.loop.freq_lock = 1;
      ce.loop.code_lock = 1;
      ce.loop.coh_ms = 4'd1;
      ce.loop.coasted = ($urandom_range(0, 99) < coast_pct);
      if (lost_ms >= 0 && channel.ch == channel_of(1) && k >= lost_ms) ce.loop.state = TRK_LOST;
      queue_event(ce);
      if (k % 100 == 0) begin
        ce = base_event(channel, EV_LATCH);
        ce.ev.sample = SAMPLE_IDX_W'(k * SAMPLES_PER_MS);
        ce.ev.epoch = EPOCH_W'(k) + epoch_base;
        ce.loop.state = TRK_PLL;
        queue_event(ce);
      end
    end
  endfunction

  // The signal's symbol timing moves by jump ms, a string boundary and 100 ms after jump_ms,
  // so the unit holds a wrong phase until its histogram contradicts it
  function void plan_jumps();
    longint all_epochs[$];
    longint good_epochs[$];
    foreach (truth.sats[n]) begin
      truth.sats[n].string_epochs(0, 0, all_epochs, good_epochs);
      foreach (all_epochs[b]) begin
        if (all_epochs[b] < jump_ms) continue;
        jump_epochs[n] = all_epochs[b] + 100;
        break;
      end
    end
  endfunction

  // The unit's phase is then wrong, so the run goes on as a new one with the moved truth
  function void jump_timing(int index);
    uc4_run old = current[channel_of(index)];
    uc4_run run = new();
    close_run(old);
    run.sat = old.sat;
    run.ch = old.ch;
    run.gen = old.gen;
    run.offset = old.offset + jump;
    run.last_epoch = old.last_epoch;
    run.switch_epoch = old.switch_epoch;
    run.held_true = held_phase_true(run);
    run.had_lock = old.had_lock;
    run.phase_locks = old.phase_locks;
    runs.push_back(run);
    current[run.ch] = run;
  endfunction

  // Stop and restart in mid-string, with events of the old run still in flight
  function void restart(int index, longint unsigned block);
    jsh_channel_model channel = channels[channel_of(index)];
    uc4_sat sat = truth.sats[index];
    chain_event_t stale_dump;
    chain_event_t stale_latch;
    chain_event_t stop_event;
    close_run(current[channel_of(index)]);
    channel.stop_at(block);
    channel.run_to(block * BLOCK_SAMPLES);
    stop_event = base_event(channel, EV_STOP);
    stop_event.ev.sample = block * BLOCK_SAMPLES;
    queue_event(stop_event);
    stale_latch = base_event(channel, EV_LATCH);
    stale_dump = base_event(channel, EV_DUMP);
    stale_dump.ev.epoch = channel.epoch + 1;
    stale_dump.ev.payload = '1;
    start_channel(sat, channel_of(index), block, sat.epochs, sat.chip, sat.code_frac, sat.carr);
    queue_event(stale_dump);
    queue_event(stale_latch);
    queue_event(stop_event);
  endfunction

  task automatic generate_signal();
    longint unsigned upto;
    for (int ms = 0; ms < signal_ms; ms++) begin
      if (dump_level) begin
        run_dumps(ms + 1);
        while (drive_queue.size() > 400) @(posedge i_clk);
        continue;
      end
      if (ms == restart_ms) restart(0, longint'(ms) * SAMPLES_PER_MS / BLOCK_SAMPLES);
      for (int n = 0; n < SAMPLES_PER_MS; n++) band.samples.push_back(truth.next_sample());
      upto = longint'(ms + 1) * SAMPLES_PER_MS;
      run_channels(upto);
      while (drive_queue.size() > 400) @(posedge i_clk);
    end
    generating = 0;
  endtask

  // Driver and monitor
  task automatic drive_events();
    forever begin
      if (drive_queue.size() == 0) begin
        i_cev_valid <= 0;
        if (!generating) return;
        @(posedge i_clk);
        continue;
      end
      repeat ($urandom_range(0, 2)) begin
        i_cev_valid <= 0;
        @(posedge i_clk);
      end
      i_cev_valid <= 1;
      i_cev <= drive_queue[0];
      do begin
        @(posedge i_clk);
        if (abort_drive) begin
          i_cev_valid <= 0;
          return;
        end
      end while (!o_cev_ready);
      void'(drive_queue.pop_front());
      events_driven++;
      i_cev_valid <= 0;
    end
  endtask

  // The switch must come in the first cycle in which its dump is offered
  bit head_offered = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (o_sym_valid) switches_seen++;
      if (o_sym_valid && !o_cev_valid) jsh_check::fail($sformatf("switch 0x%0h with no event", o_sym));
      if (o_cev_valid) begin
        if (expect_queue.size() == 0) begin
          jsh_check::fail("event offered with none expected");
        end else if (!head_offered) begin
          if (o_sym_valid != expect_switch[0])
            jsh_check::fail($sformatf("ch %0d epoch %0d: switch strobe %0d, expected %0d",
                                      o_cev.ev.ch, o_cev.ev.epoch, o_sym_valid, expect_switch[0]));
          else if (o_sym_valid) jsh_check::expect_equal(o_sym, expect_switch_value[0], "switch");
        end else if (o_sym_valid) begin
          jsh_check::fail("switch strobe after the first cycle of its dump");
        end
        head_offered = 1;
      end
      if (o_cev_valid && i_cev_ready && expect_queue.size() > 0) begin
        if (o_cev !== expect_queue[0])
          jsh_check::fail($sformatf(
                          "event %0d (kind %0d ch %0d epoch %0d): mtm 0x%0h, expected 0x%0h%s",
                          events_out,
                          expect_queue[0].ev.kind,
                          expect_queue[0].ev.ch,
                          expect_queue[0].ev.epoch,
                          o_cev.mtm,
                          expect_queue[0].mtm,
                          (o_cev.ev !== expect_queue[0].ev ||
                           o_cev.loop !== expect_queue[0].loop) ? ", ev or loop changed" : ""));
        void'(expect_queue.pop_front());
        void'(expect_switch.pop_front());
        void'(expect_switch_value.pop_front());
        events_out++;
        head_offered = 0;
      end
      if (o_irq_overflow) overflow_pulses++;
      i_cev_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  task automatic poll_fifo();
    while (generating || drive_queue.size() > 0 || expect_queue.size() > 0) begin
      repeat (4000) @(posedge i_clk);
      if (!no_poll) drain_fifo();
    end
  endtask

  task automatic check_status();
    foreach (channels[c])
      reg_read_checked(REG_MTM_CH0 + 16'(4 * c), jsh_mtm_window::channel(model, c), $sformatf("MTM_CH%0d", c));
    reg_read_checked(REG_MTM_FIFO_STATUS, jsh_mtm_window::fifo_status(model),
                     "MTM_FIFO_STATUS");
  endtask

  task automatic stop_all();
    chain_event_t ce;
    foreach (truth.sats[k]) begin
      jsh_channel_model channel = channels[channel_of(k)];
      ce = base_event(channel, EV_STOP);
      ce.ev.sample = band.count();
      queue_event(ce);
    end
    fork
      drive_events();
    join_none
    wait (drive_queue.size() == 0 && expect_queue.size() == 0);
  endtask

  // Core reset with events in flight, then a register read and an event in the first cycle
  // after it. The unit must come back with reset settings, an empty FIFO and no channel.
  // +RESET_EDGES gives the clock edges the reset is low at, 7 unless given.
  task automatic reset_probe();
    chain_event_t ce;
    corr_acc_t acc;
    int ready_in_reset = 0;
    int reset_edges = 7;
    process driver;
    void'($value$plusargs("RESET_EDGES=%d", reset_edges));
    ce = '0;
    ce.ev.kind = EV_START;
    ce.ev.gen = 8'h55;
    ce.ev.mode = MODE_OPEN;
    ce.ev.profile = 1;
    queue_event(ce);
    for (int n = 1; n <= 40; n++) begin
      ce.ev.kind = EV_DUMP;
      ce.ev.epoch = n;
      acc = '0;
      acc.p_i = ACC_W'($urandom_range(0, 400000) - 200000);
      acc.p_q = ACC_W'($urandom_range(0, 400000) - 200000);
      ce.ev.payload = acc;
      queue_event(ce);
    end
    reg_write_checked(REG_MTM_FIFO_STATUS, 32'h0001_0000);
    fork
      begin
        driver = process::self();
        drive_events();
      end
    join_none
    wait (events_out >= 12);
    abort_drive = 1;
    @(posedge i_clk);
    i_rst_n <= 0;
    @(posedge i_clk);
    repeat (reset_edges - 1) begin
      @(posedge i_clk);
      if (o_cev_valid || o_sym_valid || reg_bus.rsp.valid || o_irq_overflow)
        jsh_check::fail("a valid output in reset");
      if (o_cev_ready) ready_in_reset++;
    end

    drive_queue.delete();
    expect_queue.delete();
    expect_switch.delete();
    expect_switch_value.delete();
    head_offered = 0;
    model = new();
    entry_events.delete();
    events_in = events_out;
    overflow_pulses = 0;
    ce = '0;
    ce.ev.kind = EV_START;
    ce.ev.ch = 2;
    ce.ev.gen = 8'h03;
    ce.ev.mode = MODE_CLOSED;
    queue_event(ce);

    // After a reset of one edge the driver can still be waiting out a gap, and would offer the
    // emptied queue's head over the start, so it is stopped here
    if (driver.status() != process::FINISHED) driver.kill();
    i_rst_n <= 1;
    reg_bus.req.valid <= 1;
    reg_bus.req.write <= 0;
    reg_bus.req.addr <= WIN_MTM + REG_MTM_SYNC;
    i_cev_valid <= 1;
    i_cev <= ce;
    fork
      begin
        @(posedge i_clk);
        if (o_cev_valid || o_sym_valid || reg_bus.rsp.valid || o_irq_overflow)
          jsh_check::fail("a valid output at the first edge out of reset");
      end
      begin
        do @(posedge i_clk); while (!reg_bus.rsp.valid);
        jsh_check::expect_equal({reg_bus.rsp.error, reg_bus.rsp.rdata}, {1'b0, 32'h1410_00C8},
                                "MTM_SYNC read in the first cycle after the reset");
        reg_bus.req.valid <= 0;
      end
      begin
        do @(posedge i_clk); while (!o_cev_ready);
        i_cev_valid <= 0;
      end
    join
    wait (expect_queue.size() == 0);
    check_status();
    reg_read_checked(REG_MTM_MARK, 32'h0000_0203, "MTM_MARK after the reset");
    reg_read_checked(REG_MTM_FIFO, 0, "MTM_FIFO after the reset");
    $display("reset probe: reset low at %0d edges, o_cev_ready high in %0d of the %0d after the first",
             reset_edges, ready_in_reset, reset_edges - 1);
  endtask

  function void report();
    int expected = 0;
    int found = 0;
    int false_marks = 0;
    int returns[int];
    foreach (runs[r]) begin
      uc4_run run = runs[r];
      if (!run.passive && !run.lost) returns[run.ch] = (returns.exists(run.ch) ? returns[run.ch] : 0) + run.returns;
      $display(
          "uc4: seed %0d ch %0d gen %0d cn0 %0.1f sync_ms %0d tracked_ms %0d phase %0d strings_expected %0d found %0d locked %0d false %0d missed %0d symbols %0d symbol_errors %0d bits %0d bit_errors %0d pairing_errors %0d lock_drops %0d returns %0d false_returns %0d",
          seed, run.ch, run.gen, run.sat.cn0_dbhz, run.sync_epoch,
          (run.sync_epoch < 0) ? 0 : run.last_epoch - run.sync_epoch, run.sat.phase(run.offset),
          run.marks_expected, run.marks_found, run.marks_locked, run.marks_false,
          run.marks_missed, run.symbols_locked, run.symbol_errors, run.bits_checked,
          run.bit_errors, run.pairing_errors, run.lock_drops, run.returns, run.false_returns);
      expected += run.marks_expected;
      found += run.marks_found;
      false_marks += run.marks_false;
      if (run.passive) continue;
      if (run.sync_epoch < 0) truth_fail($sformatf("ch %0d: no symbol sync", run.ch));
      if ((run.marks_expected >= 2 || must_lock) && run.marks_locked == 0)
        truth_fail($sformatf("ch %0d: never in string lock", run.ch));
      if (lock_at_wrap && run.locked_after_wrap == 0)
        truth_fail($sformatf("ch %0d: no string epoch in lock after the wrap", run.ch));
    end
    foreach (returns[ch])
      if (returns[ch] != returns_expected)
        truth_fail($sformatf("ch %0d: %0d returns to bit sync, expected %0d", ch, returns[ch],
                             returns_expected));
    $display("%s: events %0d, switches %0d, FIFO entries %0d, string epochs expected %0d found %0d false %0d",
             test_name, events_out, switches_seen, entries_read, expected, found, false_marks);
  endfunction

  initial begin
    bit [31:0] rdata;
    bit [31:0] word;
    bit error;
    bit refused;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "uc4";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SIGNAL_MS=%d", signal_ms)) signal_ms = 10000;
    if (!$value$plusargs("TRUTH=%s", truth_path)) jsh_check::fatal("no +TRUTH file");
    void'($value$plusargs("TOL=%d", tolerance));
    if ($value$plusargs("RESTART_MS=%d", restart_ms)) restart_ms -= restart_ms % 4;
    void'($value$plusargs("COAST_PCT=%d", coast_pct));
    void'($value$plusargs("LOST_MS=%d", lost_ms));
    void'($value$plusargs("CAL_SAT=%d", cal_sat));
    no_poll = $test$plusargs("NO_POLL");
    model_only = $test$plusargs("MODEL_ONLY");
    dump_level = $test$plusargs("DUMP_LEVEL");
    hold_lock = $test$plusargs("HOLD_LOCK");
    lock_at_wrap = $test$plusargs("LOCK_AT_WRAP");
    must_lock = $test$plusargs("MUST_LOCK");
    void'($value$plusargs("READY_PCT=%d", ready_pct));
    void'($value$plusargs("RETURNS=%d", returns_expected));
    void'($value$plusargs("RETURN_CAUSE=%d", return_cause));
    void'($value$plusargs("JUMP_MS=%d", jump_ms));
    void'($value$plusargs("JUMP=%d", jump));
    void'($value$plusargs("PHASE_LOCK_MS=%d", phase_lock_ms));
    void'($value$plusargs("PHASE_LOCK_DROP_PCT=%d", phase_lock_drop_pct));
    if (jump_ms >= 0 && !dump_level) jsh_check::fatal("a timing jump needs the dump-level source");
    if (dump_level && restart_ms >= 0) jsh_check::fatal("a restart needs the sample-level source");
    void'($value$plusargs("EPOCH_BASE=%d", epoch_base));
    void'($urandom(seed));

    model = new();
    truth = new();
    truth.load(truth_path);
    band = new(0);
    band.nco_spacing = 32'(longint'($floor(0.5625e6 / truth.rate_hz * 4294967296.0 + 0.5)));
    band.chip_rate = 32'(longint'($floor(0.511e6 / truth.rate_hz * 4294967296.0 + 0.5)));
    loop_regs = new();
    foreach (channels[c]) begin
      channels[c] = new(c, band);
      channels[c].loop_regs = loop_regs;
      channels[c].dump_records = 1;
    end

    reg_bus.req   = '0;
    i_cev_valid = 0;
    i_cev       = '0;
    i_cev_ready = 0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1;
    repeat (2) @(posedge i_clk);

    // Settings before any channel runs
    reg_read_checked(REG_MTM_SYNC, model.settings.sync, "MTM_SYNC");
    reg_read_checked(REG_MTM_PATTERN, model.settings.pattern, "MTM_PATTERN");
    reg_read_checked(REG_MTM_MARK, model.settings.mark, "MTM_MARK");
    if (tolerance >= 0) reg_write_checked(REG_MTM_MARK, {20'b0, 4'd2, 3'b0, 5'(tolerance)});
    if ($value$plusargs("MARK_WORD=%h", word)) reg_write_checked(REG_MTM_MARK, word);
    if ($value$plusargs("SYNC_WORD=%h", word)) reg_write_checked(REG_MTM_SYNC, word);
    if ($value$plusargs("COH_WORD=%h", word)) reg_write_checked(REG_MTM_COH, word);
    reg_read_checked(REG_MTM_SYNC, model.settings.sync, "MTM_SYNC");
    reg_read_checked(REG_MTM_MARK, model.settings.mark, "MTM_MARK");
    reg_read_checked(REG_MTM_COH, model.settings.coh, "MTM_COH");

    foreach (truth.sats[k]) start_channel(truth.sats[k], channel_of(k), 0, 0, 0, 0, 0);
    if (jump_ms >= 0) plan_jumps();

    fork
      generate_signal();
      drive_events();
      poll_fifo();
    join_any
    wait (!generating && drive_queue.size() == 0 && expect_queue.size() == 0);
    repeat (50) @(posedge i_clk);
    if (no_poll) begin
      check_status();
      jsh_check::expect_equal(overflow_pulses, model.dropped_entries, "overflow interrupt pulses");
      if (model.dropped_entries == 0) jsh_check::fail("the FIFO never overflowed");
    end
    drain_fifo();
    check_status();
    if (no_poll) begin
      reg_write_checked(REG_MTM_FIFO_STATUS, 32'h0001_0000);
      check_status();
    end

    // The settings are locked while a channel runs
    reg_write_checked(REG_MTM_SYNC, model.settings.sync);

    foreach (current[ch]) close_run(current[ch]);
    stop_all();
    repeat (50) @(posedge i_clk);
    drain_fifo();
    check_status();
    reg_write_checked(REG_MTM_SYNC, model.settings.sync);
    if (!no_poll) jsh_check::expect_equal(model.dropped_entries, 0, "entries the model dropped");
    jsh_check::expect_equal(overflow_pulses, model.dropped_entries, "overflow interrupt pulses");

    if ($test$plusargs("RESET_PROBE")) reset_probe();
    report();
    if (jsh_check::errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, jsh_check::errors);
    $finish;
  end

  // Cycle watchdog: the run fails when neither an event nor a register answer moves for
  // the limit
  initial begin
    longint unsigned limit = 2_000_000;
    longint unsigned idle = 0;
    void'($value$plusargs("WATCHDOG=%d", limit));
    forever begin
      @(posedge i_clk);
      if ((o_cev_valid && i_cev_ready) || reg_bus.rsp.valid) idle = 0;
      else idle++;
      if (idle > limit) jsh_check::fatal($sformatf("watchdog: %0d cycles without progress", idle));
    end
  end
endmodule
