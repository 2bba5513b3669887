// One channel: NCOs, code registers, correlators, latches and its records

class jsh_word_segment;
  longint unsigned from_sample;
  bit [FREQ_W-1:0] carr_word;
  bit [FREQ_W-1:0] code_word;
endclass

// Start values and commanded words of one run, for the closed-form phase check
class jsh_run_history;
  bit [GEN_W-1:0] gen;
  int band;
  longint unsigned start_sample;
  bit [31:0] start_carr_frac;
  int start_chip;
  bit [31:0] start_code_frac;
  longint unsigned stop_sample;
  bit stopped = 0;
  jsh_word_segment segments[$];

  // Carrier phase and code position (2^-32 chip from chip 0 of epoch 0) before a sample
  function void phase_at(longint unsigned sample, output bit [63:0] carr,
                         output longint unsigned position);
    longint unsigned upto;
    longint unsigned length;
    carr = {32'b0, start_carr_frac};
    position = (longint'(start_chip) << 32) + longint'(start_code_frac);
    foreach (segments[k]) begin
      if (segments[k].from_sample >= sample) break;
      upto = (k + 1 < segments.size()) ? segments[k+1].from_sample : sample;
      if (upto > sample) upto = sample;
      length = upto - segments[k].from_sample;
      carr += length * {{32{segments[k].carr_word[31]}}, segments[k].carr_word};
      position += length * longint'(segments[k].code_word);
    end
  endfunction
endclass

class jsh_channel_model;
  int ch;
  jsh_band_model band_model;

  // Run configuration
  bit [BAND_W-1:0] band;
  int slot;
  int mode;
  bit [HALF_SPACING_W-1:0] half_spacing;
  bit [GEN_W-1:0] gen = 0;
  bit running = 0;
  longint unsigned start_sample;
  longint unsigned next_sample;
  longint unsigned stop_sample;
  bit stop_pending = 0;
  int stop_reason = STOP_HOST;
  bit host_pending = 0;
  bit lost_pending = 0;
  bit error_pending = 0;
  int error_reason = STOP_NONE;
  longint unsigned host_sample;
  int host_reason = STOP_HOST;
  longint unsigned lost_sample;
  longint unsigned error_sample;

  // Loop state, and the registers and delay it works with
  jsh_loop_regs loop_regs;
  jsh_loop_channel loop;
  int profile;

  // Calibration window of a calibration run, coasting of a tracking run
  jsh_cal_window cal_window;
  longint unsigned last_dump_sample;
  bit coasted_dump = 0;
  // Half-epoch sample counts of the epoch in hand, and a dump coasted for blanking
  blank_counts_t blank_counts = '0;
  bit blanked_dump = 0;
  // Tracking dumps by their flagged samples: some but not coasted, coasted with both halves
  // wholly flagged, coasted with one half wholly flagged and the other not
  int dumps_partly_blanked = 0;
  int dumps_wholly_blanked = 0;
  int dumps_half_blanked = 0;
  // Samples from here on wait until the stop that the sequencer chose is known
  longint unsigned hold_sample = '1;
  int update_delay = 2;

  // NCO and code state before next_sample
  bit [63:0] carr;
  bit [31:0] code_frac;
  int chip;
  bit [EPOCH_W-1:0] epoch;
  bit [LFSR_W-1:0] lfsr_p;
  bit [LFSR_W-1:0] lfsr_n;
  bit [FREQ_W-1:0] carr_word;
  bit [FREQ_W-1:0] code_word;
  int acc_e_i, acc_e_q, acc_p_i, acc_p_q, acc_l_i, acc_l_q, acc_n_i, acc_n_q, acc_h_i, acc_h_q;

  // Words still to take effect, and the history of every run by generation
  jsh_word_segment pending[$];
  jsh_run_history history;
  jsh_run_history runs[int];

  // Meander unit shared by all channels, when the model has one
  jsh_mtm_model mtm;
  int mtm_switches = 0;
  int mtm_string_epochs = 0;

  // Record switches in force, and the expected records of the channel
  bit writer_enabled = 0;
  bit dump_records = 0;
  bit status_records = 0;
  jsh_record expected[$];
  int dumps = 0;
  int latches = 0;

  // Wipe-off products for every phase index and canonical sample
  static int wipe_i[64][256];
  static int wipe_q[64][256];
  static bit wipe_ready = 0;

  function new(int ch, jsh_band_model band_model);
    this.ch = ch;
    this.band_model = band_model;
    build_wipe();
  endfunction

  static function void build_wipe();
    int value_i;
    int value_q;
    if (wipe_ready) return;
    jsh_math::init();
    for (int k = 0; k < 64; k++) begin
      for (int s = 0; s < 256; s++) begin
        value_i = 2 * int'($signed(4'(s))) + 1;
        value_q = 2 * int'($signed(4'(s >> 4))) + 1;
        wipe_i[k][s] = value_i * jsh_math::cos_table[k] + value_q * jsh_math::sin_table[k];
        wipe_q[k][s] = value_q * jsh_math::cos_table[k] - value_i * jsh_math::sin_table[k];
      end
    end
    wipe_ready = 1;
  endfunction

  static function longint acc_value(int value);
    bit [ACC_W-1:0] wrapped;
    wrapped = ACC_W'(value);
    return longint'($signed(wrapped));
  endfunction

  static function bit [31:0] sext_acc(int value);
    bit [ACC_W-1:0] wrapped;
    wrapped = ACC_W'(value);
    return 32'($signed(wrapped));
  endfunction

  function void clear_acc();
    {acc_e_i, acc_e_q, acc_p_i, acc_p_q, acc_l_i, acc_l_q} = '0;
    {acc_n_i, acc_n_q, acc_h_i, acc_h_q} = '0;
  endfunction

  function void start(bit [BAND_W-1:0] band, int slot, int mode, int profile,
                      bit [15:0] half_spacing, longint unsigned block, bit [31:0] doppler,
                      bit [31:0] code_corr, bit [31:0] carr_word, bit [31:0] code_word, int chip,
                      bit [31:0] code_frac, bit [31:0] carr_frac);
    jsh_word_segment segment = new();
    history = new();
    this.profile = profile;
    loop = new(loop_regs, mode, profile, doppler, code_corr);
    stop_reason = STOP_HOST;
    host_pending = 0;
    lost_pending = 0;
    error_pending = 0;
    this.band = band;
    this.slot = slot;
    this.mode = mode;
    this.half_spacing = half_spacing;
    gen = gen + 1;
    running = 1;
    stop_pending = 0;
    start_sample = block * BLOCK_SAMPLES;
    next_sample = start_sample;
    last_dump_sample = start_sample;
    hold_sample = '1;
    cal_window = null;
    carr = {32'b0, carr_frac};
    this.code_frac = code_frac;
    this.chip = chip;
    epoch = 0;
    jsh_math::init();
    lfsr_p = jsh_math::ranging_state[chip];
    lfsr_n = jsh_math::noise_state[chip];
    this.carr_word = carr_word;
    this.code_word = code_word;
    clear_acc();
    blank_counts = '0;
    blanked_dump = 0;
    pending.delete();
    history.gen = gen;
    history.band = int'(band);
    history.start_sample = start_sample;
    history.start_carr_frac = carr_frac;
    history.start_chip = chip;
    history.start_code_frac = code_frac;
    segment.from_sample = start_sample;
    segment.carr_word = carr_word;
    segment.code_word = code_word;
    history.segments.push_back(segment);
    runs[int'(gen)] = history;
    if (status_records) emit_status(1, 0, start_sample);
    if (mtm != null) void'(mtm.take(meander_event(EV_START)));
  endfunction

  // Host, LOST and error stops are kept apart. The earliest wins, and on a tie an error
  // stop wins over LOST and LOST over a host stop. A second error stop leaves the first in
  // place, and a host stop below the start block stops the channel at its start block.
  function void stop_at(longint unsigned block, int reason = STOP_HOST);
    longint unsigned sample;
    sample = block * BLOCK_SAMPLES;
    case (reason)
      STOP_HOST, STOP_CAL_DONE, STOP_CAL_ABORT: begin
        host_sample  = (sample < start_sample) ? start_sample : sample;
        host_pending = 1;
        host_reason  = reason;
      end
      STOP_LOST: begin
        if (!lost_pending || sample < lost_sample) lost_sample = sample;
        lost_pending = 1;
      end
      STOP_OVERRUN, STOP_INPUT_LOST: begin
        if (!error_pending) begin
          error_sample  = sample;
          error_reason  = reason;
          error_pending = 1;
        end
      end
      default:
      jsh_check::fail($sformatf("channel %0d: stop reason %0d is not modelled", ch, reason));
    endcase
    stop_pending = 1;

    stop_sample  = '1;
    if (host_pending) begin
      stop_sample = host_sample;
      stop_reason = host_reason;
    end
    if (lost_pending && lost_sample <= stop_sample) begin
      stop_sample = lost_sample;
      stop_reason = STOP_LOST;
    end
    if (error_pending && error_sample <= stop_sample) begin
      stop_sample = error_sample;
      stop_reason = error_reason;
    end
  endfunction

  // Drop pending updates from a sample on, as a newer host update replaces them
  function void replace_pending(longint unsigned from_sample);
    for (int k = pending.size() - 1; k >= 0; k--) begin
      if (pending[k].from_sample >= from_sample) pending.delete(k);
    end
    for (int k = history.segments.size() - 1; k > 0; k--) begin
      if (history.segments[k].from_sample >= from_sample) history.segments.delete(k);
    end
  endfunction

  function void update_at(longint unsigned block, bit [31:0] carr_word, bit [31:0] code_word);
    jsh_word_segment segment = new();
    segment.from_sample = block * BLOCK_SAMPLES;
    segment.carr_word   = carr_word;
    segment.code_word   = code_word;
    pending.push_back(segment);
    history.segments.push_back(segment);
  endfunction

  function void emit_status(bit is_start, int reason, longint unsigned sample);
    jsh_record record = new();
    record.add(jsh_header(
               REC_STATUS, ch, REC_STATUS_WORDS, {1'b0, is_start, 1'b0, band}, band_model.tbgen),
               JSH_HEADER_MASK);
    record.add({4'(reason), 12'b0, 48'(sample)}, 64'hF000_FFFF_FFFF_FFFF);
    record.sample = sample;
    expected.push_back(record);
  endfunction

  function void count_blanked_dump();
    bit first_whole;
    bit second_whole;
    first_whole = blank_counts.first_samples > 0 &&
        blank_counts.first_blanked == blank_counts.first_samples;
    second_whole = blank_counts.second_samples > 0 &&
        blank_counts.second_blanked == blank_counts.second_samples;
    if (first_whole && second_whole) dumps_wholly_blanked++;
    else if (first_whole || second_whole) dumps_half_blanked++;
    else if (blank_counts.first_blanked + blank_counts.second_blanked > 0) dumps_partly_blanked++;
  endfunction

  function void emit_dump(longint unsigned sample);
    jsh_record record = new();
    dumps++;
    if (!dump_records) return;
    record.add(jsh_header(REC_DUMP, ch, REC_DUMP_WORDS,
                          {1'b0, blanked_dump, coasted_dump | blanked_dump, band}, band_model.tbgen),
               JSH_HEADER_MASK);
    record.add({epoch, epoch_flagged(), gen, 8'b0}, 64'hFFFF_FFFF_FFFF_FF00);
    record.add({16'b0, 48'(sample)}, 64'h0000_FFFF_FFFF_FFFF);
    record.add({sext_acc(acc_e_i), sext_acc(acc_e_q)});
    record.add({sext_acc(acc_p_i), sext_acc(acc_p_q)});
    record.add({sext_acc(acc_l_i), sext_acc(acc_l_q)});
    record.add({sext_acc(acc_n_i), sext_acc(acc_n_q)});
    record.add({sext_acc(acc_h_i), sext_acc(acc_h_q)});
    record.sample = sample;
    expected.push_back(record);
  endfunction

  function bit [15:0] epoch_flagged();
    int total;
    total = int'(blank_counts.first_blanked) + int'(blank_counts.second_blanked);
    return (total > 65535) ? 16'hFFFF : 16'(total);
  endfunction

  // Code phase minus a bias in 2^-32 chip, with borrow and carry across the epoch
  static function bit [63:0] corrected_code(bit [22:0] epoch23, int chip, bit [31:0] frac,
                                            bit [15:0] bias);
    longint position;
    longint epoch_length;
    bit [22:0] epoch_out;
    epoch_length = longint'(CODE_LEN) << 32;
    position = (longint'(chip) << 32) + longint'(frac) - (longint'($signed(bias)) <<< 16);
    epoch_out = epoch23;
    if (position < 0) begin
      position += epoch_length;
      epoch_out = epoch_out - 1;
    end else if (position >= epoch_length) begin
      position -= epoch_length;
      epoch_out = epoch_out + 1;
    end
    return {epoch_out, 9'(position >> 32), position[31:0]};
  endfunction

  function void emit_latch(longint unsigned tic);
    jsh_record record = new();
    jsh_bias_table table_used;
    bit [63:0] raw_code;
    bit [63:0] loop_mask;
    bit [15:0] code_bias;
    bit [15:0] carr_bias;
    latches++;
    if (!writer_enabled) return;
    table_used = band_model.table_for(tic);
    code_bias  = table_used.code_bias[slot];
    carr_bias  = table_used.carr_bias[slot];
    raw_code   = {epoch[22:0], 9'(chip), code_frac};
    loop_mask  = 64'hFFFF_FFFF_FFFF_FFFF;
    record.add(jsh_header(REC_MEAS, ch, REC_MEAS_WORDS,
                          {band_model.notched_at(next_sample), loop.last_blanked, 1'b0, band},
                          band_model.tbgen),
               JSH_HEADER_MASK);
    record.add(
        {32'(tic), 16'(loop.cn0), gen, 4'(slot), 2'(loop.state), loop.phase_lock, loop.code_lock},
        loop_mask);
    record.add(carr);
    record.add(raw_code);
    record.add({carr_word, code_word});
    record.add({32'(table_used.first_tic), code_bias, carr_bias});
    record.add(carr - (64'($signed(carr_bias)) << 16));
    record.add(corrected_code(epoch[22:0], chip, code_frac, code_bias));
    record.sample = next_sample;
    expected.push_back(record);
  endfunction

  function void emit_string(longint unsigned sample, bit polarity, bit lock);
    jsh_record record = new();
    mtm_string_epochs++;
    if (!writer_enabled) return;
    record.add(jsh_header(REC_STRING, ch, REC_STRING_WORDS, {3'b0, band}, band_model.tbgen),
               JSH_HEADER_MASK);
    record.add({gen, 6'b0, lock, polarity, 48'(sample)}, 64'hFF03_FFFF_FFFF_FFFF);
    record.sample = sample;
    expected.push_back(record);
  endfunction

  // Chain event of this channel as the meander unit takes it
  function chain_event_t meander_event(ev_kind_e kind);
    chain_event_t cev;
    cev = '0;
    cev.ev.kind = kind;
    cev.ev.ch = CH_W'(ch);
    cev.ev.gen = gen;
    cev.ev.band = band;
    cev.ev.mode = ch_mode_e'(mode);
    cev.ev.profile = PROFILE_W'(profile);
    cev.ev.epoch = epoch;
    return cev;
  endfunction

  // The meander unit sees the dump after the loop; its switch reaches the loop a few
  // epochs ahead, and an accepted mark gives a string epoch record after the dump record
  function void meander_dump(longint unsigned sample);
    chain_event_t cev;
    corr_acc_t acc;
    jsh_mtm_outcome outcome;
    cev = meander_event(EV_DUMP);
    cev.ev.sample = SAMPLE_IDX_W'(sample);
    acc = '0;
    acc.p_i = ACC_W'(acc_p_i);
    acc.p_q = ACC_W'(acc_p_q);
    cev.ev.payload = acc;
    cev.loop.state = trk_state_e'(loop.state);
    cev.loop.phase_lock = loop.phase_lock;
    cev.loop.coasted = coasted_dump | blanked_dump;
    cev.loop.blanked = blanked_dump;
    outcome = mtm.take(cev);
    if (outcome.switched) begin
      mtm_switches++;
      loop.take_switch(outcome.switch_out);
    end
    if (outcome.cev.mtm.string_epoch)
      emit_string(sample, outcome.cev.mtm.polarity, outcome.cev.mtm.string_lock);
  endfunction

  // The loop sees every dump; a closed-loop channel gets one update from each
  function void close_epoch(longint unsigned sample);
    bit stop;
    longint unsigned apply_block;
    bit [31:0] new_carr;
    bit [31:0] new_code;
    if (mode == MODE_CAL) begin
      close_window(sample);
      return;
    end
    loop.dump_epoch = epoch;
    stop = loop.dump(
        acc_value(
            acc_e_i
        ),
        acc_value(
            acc_e_q
        ),
        acc_value(
            acc_p_i
        ),
        acc_value(
            acc_p_q
        ),
        acc_value(
            acc_l_i
        ),
        acc_value(
            acc_l_q
        ),
        acc_value(
            acc_n_i
        ),
        acc_value(
            acc_n_q
        ),
        acc_value(
            acc_h_i
        ),
        acc_value(
            acc_h_q),
        coasted_dump,
        blanked_dump
    );
    if (mtm != null) meander_dump(sample);
    if (mode != MODE_CLOSED) return;
    apply_block = (sample >> BLOCK_SHIFT) + 1 + update_delay;
    new_carr = jsh_math::carrier_word(band_model.slot_carrier(slot), 32'(loop.doppler));
    new_code = jsh_math::code_word(band_model.chip_rate, band_model.ratio[slot], 32'(loop.doppler),
                                   32'(loop.code_corr));
    update_at(apply_block, new_carr, new_code);
    if (stop) stop_at(apply_block, STOP_LOST);
  endfunction

  // Calibration dumps go into the window, and the run holds once the window has closed
  function void close_window(longint unsigned sample);
    if (cal_window == null) return;
    if (cal_window.dump(
            longint'(epoch), sample, band_model.first_slot[0], acc_value(acc_e_i), acc_value(acc_e_q),
            acc_value(acc_p_i), acc_value(acc_p_q), acc_value(acc_l_i), acc_value(acc_l_q),
            band_model.cal.c1[cal_window.slot], band_model.cal.c3[cal_window.slot]
        )) begin
      band_model.cal.take_result(cal_window);
      hold_sample = ((sample >> BLOCK_SHIFT) + 1) * BLOCK_SAMPLES;
    end
  endfunction

  // Run the channel over every sample below limit that it owns
  function void run_to(longint unsigned limit);
    longint unsigned end_sample;
    longint unsigned next_tic;
    longint unsigned tic_at;
    bit tic_unsure;
    bit [32:0] code_sum;
    bit [32:0] early_sum;
    bit [31:0] h;
    int phase;
    int s;
    int wi;
    int wq;
    int early;
    int prompt;
    int late;
    int noise;
    bit wrapped;
    bit flagged;
    bit first_half;

    if (!running) return;
    end_sample = limit;
    if (stop_pending && stop_sample < end_sample) end_sample = stop_sample;
    if (!stop_pending && hold_sample < end_sample) end_sample = hold_sample;
    if (end_sample > band_model.ready_count()) end_sample = band_model.ready_count();
    h = {half_spacing, 16'b0};

    if (!band_model.next_tic_at(next_sample, next_tic, tic_at, tic_unsure)) tic_at = '1;

    while (next_sample < end_sample) begin
      // Words change at the apply sample, ahead of a latch there
      while (pending.size() > 0 && pending[0].from_sample <= next_sample) begin
        carr_word = pending[0].carr_word;
        code_word = pending[0].code_word;
        void'(pending.pop_front());
      end

      if (next_sample == tic_at) begin
        if (tic_unsure && writer_enabled)
          jsh_check::fail($sformatf(
                          "channel %0d: whether TIC %0d passed before TIC_CTRL was cleared depends on timing",
                          ch, next_tic));
        emit_latch(next_tic);
        if (!band_model.next_tic_at(next_sample + 1, next_tic, tic_at, tic_unsure)) tic_at = '1;
      end

      // Correlate
      phase = int'(carr[31:26]);
      s = int'(band_model.notched_sample(next_sample));
      flagged = band_model.blanked_at(next_sample);
      wi = flagged ? 0 : wipe_i[phase][s];
      wq = flagged ? 0 : wipe_q[phase][s];
      first_half = chip < 256;
      prompt = lfsr_p[6] ? -1 : 1;
      early_sum = {1'b0, code_frac} + {1'b0, h};
      early = early_sum[32] ? (lfsr_p[5] ? -1 : 1) : prompt;
      late = (code_frac < h) ? (lfsr_p[7] ? -1 : 1) : prompt;
      noise = lfsr_n[8] ? -1 : 1;
      acc_e_i += early * wi;
      acc_e_q += early * wq;
      acc_p_i += prompt * wi;
      acc_p_q += prompt * wq;
      acc_l_i += late * wi;
      acc_l_q += late * wq;
      acc_n_i += noise * wi;
      acc_n_q += noise * wq;

      // Advance
      carr = carr + {{32{carr_word[31]}}, carr_word};
      code_sum = {1'b0, code_frac} + {1'b0, code_word};
      code_frac = code_sum[31:0];
      wrapped = 0;
      if (code_sum[32]) begin
        lfsr_p = jsh_math::step_ranging(lfsr_p);
        lfsr_n = jsh_math::step_noise(lfsr_n);
        chip++;
        if (chip == CODE_LEN) begin
          chip = 0;
          epoch++;
          wrapped = 1;
        end
        if (chip == 256) begin
          acc_h_i = acc_p_i;
          acc_h_q = acc_p_q;
        end
      end
      next_sample++;
      if (first_half) begin
        blank_counts.first_samples++;
        blank_counts.first_blanked += flagged;
      end else begin
        blank_counts.second_samples++;
        blank_counts.second_blanked += flagged;
      end

      if (wrapped) begin
        coasted_dump = (mode != MODE_CAL) && band_model.cal.coasts(last_dump_sample, next_sample);
        blanked_dump = (mode != MODE_CAL) && jsh_loop_channel::blank_coasts(blank_counts);
        if (mode != MODE_CAL) count_blanked_dump();
        last_dump_sample = next_sample;
        emit_dump(next_sample);
        close_epoch(next_sample);
        clear_acc();
        blank_counts = '0;
      end
    end

    if (stop_pending && next_sample == stop_sample) begin
      if (status_records) emit_status(0, stop_reason, stop_sample);
      history.stop_sample = stop_sample;
      history.stopped = 1;
      if (mtm != null) void'(mtm.take(meander_event(EV_STOP)));
      running = 0;
      stop_pending = 0;
      host_pending = 0;
      host_reason = STOP_HOST;
      lost_pending = 0;
      error_pending = 0;
    end
  endfunction
endclass
