// Records from the ring against the model, plus the invariants that hold for every run

class jsh_scoreboard;
  jsh_ref_model model;
  jsh_record seen[NUM_CHANNELS][$];

  longint unsigned next_seq = 0;
  longint unsigned next_tic[NUM_BANDS];
  longint unsigned tic_index[NUM_BANDS];
  int matched[6];
  int with_cn0 = 0;
  int with_phase_lock = 0;
  int with_code_lock = 0;
  int in_pll = 0;
  int measurements[NUM_CHANNELS][int];
  int mismatches = 0;

  // Prompt and noise-arm power of channels placed on a satellite
  bit on_signal[NUM_CHANNELS];
  real prompt_power[NUM_CHANNELS];
  real noise_power[NUM_CHANNELS];
  int power_dumps[NUM_CHANNELS];
  // Every dump record, one line each, when a file is open
  int dump_file = 0;

  function new(jsh_ref_model model);
    this.model = model;
    foreach (next_tic[b]) begin
      next_tic[b]  = 0;
      tic_index[b] = 0;
    end
    foreach (matched[k]) matched[k] = 0;
    foreach (on_signal[c]) begin
      on_signal[c] = 0;
      prompt_power[c] = 0.0;
      noise_power[c] = 0.0;
      power_dumps[c] = 0;
    end
  endfunction

  function void take(jsh_record record);
    rec_hdr_t header;
    header = record.header();
    if (header.seq != 32'(next_seq))
      jsh_check::fail($sformatf(
                      "record sequence %0d, expected %0d: %s", header.seq, next_seq, record.sprint()
                      ));
    next_seq = longint'(header.seq) + 1;

    if (header.rtype == REC_TIC) begin
      take_tic(record);
    end else if (header.ch < NUM_CHANNELS) begin
      seen[header.ch].push_back(record);
    end else begin
      jsh_check::fail($sformatf("record of an unknown channel: %s", record.sprint()));
    end
  endfunction

  function void take_tic(jsh_record record);
    rec_hdr_t header;
    int band;
    jsh_band_model band_model;
    longint unsigned tic;
    longint unsigned order;
    longint unsigned sample;
    longint unsigned index;
    header = record.header();
    band   = int'(header.flags[REC_FLAG_BAND]);
    if (band >= NUM_BANDS || record.words.size() != REC_TIC_WORDS || header.ch != 8'hFF) begin
      jsh_check::fail($sformatf("malformed TIC record: %s", record.sprint()));
      return;
    end
    band_model = model.bands[band];
    // TIC numbers start again at each enable, so the record is placed among all of the band's TICs
    order = next_tic[band];
    next_tic[band]++;
    if (!band_model.ordered_tic(order, tic, sample)) begin
      jsh_check::fail($sformatf("band %0d: TIC record beyond the %0d TICs of the model: %s", band,
                                order, record.sprint()));
      return;
    end
    matched[REC_TIC]++;
    jsh_check::expect_equal(header.len, REC_TIC_WORDS, "TIC record length");
    jsh_check::expect_equal(header.tbgen, band_model.tbgen, "TIC record time-base generation");
    jsh_check::expect_equal(record.words[1][31:0], 32'(tic), $sformatf("band %0d TIC number", band
                            ));
    jsh_check::expect_equal(record.words[4][47:0], sample, $sformatf(
                            "band %0d TIC %0d sample", band, tic));
    tic_counts.push_back('{band: band, tic: tic, order: order, sample: sample, word: record.words[5]});
    check_tic_counts(0);
    for (int b = 0; b < MAX_BANDS; b++) begin
      jsh_check::expect_equal(record.words[1][32+8*b+:8],
                              (b < NUM_BANDS) ? model.bands[b].tbgen : 0, $sformatf(
                              "TIC record generation of band %0d", b));
      index = record.words[2+b][47:0];
      // Sample indices depend on timing and are checked against their bounds
      if (b < NUM_BANDS) begin
        if (index > model.bands[b].count() || index < tic_index[b])
          jsh_check::fail($sformatf(
                          "TIC %0d band %0d index %0d outside %0d to %0d",
                          tic,
                          b,
                          index,
                          tic_index[b],
                          model.bands[b].count()
                          ));
        tic_index[b] = index;
        if (b == band && index <= sample)
          jsh_check::fail($sformatf(
                          "TIC %0d record formed at index %0d before its sample %0d", tic, index, sample));
      end else if (index != 0) begin
        jsh_check::fail($sformatf("TIC %0d index %0d for a band the build lacks", tic, index));
      end
    end
  endfunction

  // Word 5 of a TIC record waits until the ADC monitor has handed the model the samples that
  // push the TIC sample out of the blanker, which it can do a little after the design has them
  typedef struct {
    int band;
    longint unsigned tic;
    longint unsigned order;
    longint unsigned sample;
    bit [63:0] word;
  } tic_count_t;
  tic_count_t tic_counts[$];

  function void check_tic_counts(bit at_end);
    while (tic_counts.size() > 0) begin
      tic_count_t t;
      jsh_band_model band_model;
      t = tic_counts[0];
      band_model = model.bands[t.band];
      if (band_model.count() <= t.sample + BLANK_DELAY) begin
        if (!at_end) return;
        jsh_check::fail($sformatf("band %0d TIC %0d: the model never had the samples to judge word 5",
                                  t.band, t.tic));
      end
      void'(tic_counts.pop_front());
      if (band_model.count() <= t.sample + BLANK_DELAY) continue;
      band_model.run_notch(t.sample);
      jsh_check::expect_equal(t.word, 64'(band_model.tic_blank_count_in_order(t.order)), $sformatf(
                              "band %0d TIC %0d flagged samples", t.band, t.tic));
    end
  endfunction

  // Compare every seen record that the model has already produced
  function void compare_all();
    foreach (seen[c]) compare_channel(c);
    check_tic_counts(0);
  endfunction

  function void compare_channel(int ch);
    jsh_record want;
    jsh_record got;
    string difference;
    while (seen[ch].size() > 0 && model.channels[ch].expected.size() > 0) begin
      want = model.channels[ch].expected.pop_front();
      got = seen[ch].pop_front();
      difference = want.compare(got);
      if (difference != "") begin
        mismatches++;
        jsh_check::fail($sformatf(
                        "channel %0d %s record at sample %0d: %s\n  expected %s\n  seen     %s",
                        ch,
                        jsh_record::type_name(
                            want.rtype()
                        ),
                        want.sample,
                        difference,
                        want.sprint(),
                        got.sprint()
                        ));
      end else begin
        matched[want.rtype()]++;
      end
      check_integral(ch, got, (want.rtype() == REC_MEAS) ? want.sample : '1);
      if (got.rtype() == REC_MEAS) begin
        if (got.words[1][31:16] != 0) with_cn0++;
        if (got.words[1][1]) with_phase_lock++;
        if (got.words[1][0]) with_code_lock++;
        if (got.words[1][3:2] == TRK_PLL) in_pll++;
        if (measurements[ch].exists(int'(got.words[1][15:8])))
          measurements[ch][int'(got.words[1][15:8])]++;
        else measurements[ch][int'(got.words[1][15:8])] = 1;
      end
      // The first epoch of a run is partial, so only later ones are weighed
      if (got.rtype() == REC_DUMP && on_signal[ch] && got.words[1][63:32] >= 2) add_power(ch, got);
      if (got.rtype() == REC_DUMP && dump_file != 0) write_dump(ch, got);
    end
  endfunction

  // Phases in records against the integral of the commanded words. The TIC sample of a
  // measurement record comes from the model's TIC grid, since TIC numbers restart at each enable.
  function void check_integral(int ch, jsh_record got, longint unsigned tic_sample = '1);
    jsh_run_history run;
    jsh_band_model band_model;
    bit [63:0] carr;
    longint unsigned position;
    longint unsigned epoch_length;
    longint unsigned target;
    longint unsigned sample;
    int gen;

    if (got.rtype() != REC_DUMP && got.rtype() != REC_MEAS) return;
    gen = int'(got.words[1][15:8]);
    if (!model.channels[ch].runs.exists(gen)) return;
    run = model.channels[ch].runs[gen];
    band_model = model.bands[run.band];
    epoch_length = longint'(CODE_LEN) << 32;

    if (got.rtype() == REC_MEAS) begin
      sample = (tic_sample != '1) ? tic_sample : band_model.tic_sample(longint'(got.words[1][63:32]));
      run.phase_at(sample, carr, position);
      if (got.words[2] != carr || got.words[3][31:0] != position[31:0] ||
          got.words[3][40:32] != 9'((position % epoch_length) >> 32) ||
          got.words[3][63:41] != 23'(position / epoch_length))
        jsh_check::fail($sformatf(
                        "channel %0d TIC %0d phases differ from the integral at sample %0d: carrier %016h code %0d.%0d epoch %0d",
                        ch,
                        got.words[1][63:32],
                        sample,
                        carr,
                        (position % epoch_length) >> 32,
                        position[31:0],
                        position / epoch_length
                        ));
    end else begin
      // The epoch sample is the first whose code position reaches the epoch
      sample = got.words[2][47:0];
      target = longint'(got.words[1][63:32]) * epoch_length;
      run.phase_at(sample, carr, position);
      if (position < target) begin
        jsh_check::fail($sformatf(
                        "channel %0d epoch %0d dumped at %0d before the code reaches it",
                        ch,
                        got.words[1][63:32],
                        sample
                        ));
      end else begin
        run.phase_at(sample - 1, carr, position);
        if (position >= target)
          jsh_check::fail($sformatf(
                          "channel %0d epoch %0d dumped at %0d after the code passed it",
                          ch,
                          got.words[1][63:32],
                          sample
                          ));
      end
    end
  endfunction

  function void add_power(int ch, jsh_record got);
    real value_i;
    real value_q;
    value_i = real'($signed(got.words[4][63:32]));
    value_q = real'($signed(got.words[4][31:0]));
    prompt_power[ch] += value_i * value_i + value_q * value_q;
    value_i = real'($signed(got.words[6][63:32]));
    value_q = real'($signed(got.words[6][31:0]));
    noise_power[ch] += value_i * value_i + value_q * value_q;
    power_dumps[ch]++;
  endfunction

  function void write_dump(int ch, jsh_record got);
    $fdisplay(dump_file, "dump %0d %0d %0d %0d %0d %0d %0d %0d", ch, got.words[1][63:32],
              got.words[2][47:0], got.words[1][31:16], $signed(got.words[4][63:32]),
              $signed(got.words[4][31:0]), $signed(got.words[6][63:32]),
              $signed(got.words[6][31:0]));
  endfunction

  // Lowest summed prompt to noise-arm power that a channel on a 44 dB-Hz satellite of a 1-bit
  // band, next to 15 others of 52 dB-Hz, reaches with probability 1 - 1e-5 over 1 to 16 weighed
  // dumps (dv/scripts/power_check.py). One dump expects 16.1, but the noise arm of a single dump
  // is exponential, so a fixed 4 fails such a channel 4% of the time. Beyond 16 dumps the last
  // value holds, which only makes the check easier.
  function real power_threshold(int dumps);
    real levels[16] = '{0.456, 1.385, 2.087, 2.656, 3.135, 3.548, 3.912, 4.235, 4.527, 4.792,
                       5.035, 5.258, 5.466, 5.658, 5.839, 6.008};
    return levels[(dumps > 16) ? 15 : dumps - 1];
  endfunction

  function bit sees_satellite(int ch);
    return prompt_power[ch] >= power_threshold(power_dumps[ch]) * noise_power[ch];
  endfunction

  // After the drain: nothing may be left on either side
  function void final_check(longint unsigned final_index[NUM_BANDS]);
    longint unsigned tics;
    compare_all();
    check_tic_counts(1);
    foreach (model.channels[c]) begin
      if (model.channels[c].running)
        jsh_check::fail($sformatf("channel %0d still runs in the model at the end", c));
      if (model.channels[c].expected.size() > 0)
        jsh_check::fail($sformatf(
                        "channel %0d: %0d records missing, first %s at sample %0d",
                        c,
                        model.channels[c].expected.size(),
                        model.channels[c].expected[0].sprint(),
                        model.channels[c].expected[0].sample
                        ));
      if (seen[c].size() > 0)
        jsh_check::fail($sformatf(
                        "channel %0d: %0d records beyond the model, first %s",
                        c,
                        seen[c].size(),
                        seen[c][0].sprint()
                        ));
    end
    // Every TIC sample inside a run gives that run one measurement record
    foreach (model.channels[c]) begin
      foreach (model.channels[c].runs[gen]) begin
        jsh_run_history run = model.channels[c].runs[gen];
        jsh_band_model band_model = model.bands[run.band];
        longint first;
        longint last;
        int want;
        int got;
        if (!run.stopped || !model.meas_ctrl[0]) continue;
        first = longint'(band_model.tics_below(run.start_sample));
        last  = longint'(band_model.tics_below(run.stop_sample));
        want  = int'(last - first);
        got   = measurements[c].exists(gen) ? measurements[c][gen] : 0;
        if (got != want)
          jsh_check::fail(
              $sformatf(
              "channel %0d run %0d: %0d measurement records for %0d TICs", c, gen, got, want));
      end
    end

    // The last BLANK_DELAY samples stay in the blanker's line once the ADC
    // stops, so a TIC among them has no count and no record yet
    foreach (model.bands[b]) begin
      longint unsigned tapped_end;
      tapped_end = (final_index[b] > BLANK_DELAY) ? final_index[b] - BLANK_DELAY : 0;
      tics = model.bands[b].tics_below(tapped_end);
      if (next_tic[b] != tics)
        jsh_check::fail($sformatf(
                        "band %0d: %0d TIC records for %0d TIC samples below tapped index %0d",
                        b,
                        next_tic[b],
                        tics,
                        tapped_end
                        ));
    end
    foreach (on_signal[c]) begin
      if (!on_signal[c]) continue;
      if (power_dumps[c] == 0)
        jsh_check::fail($sformatf("channel %0d: no full epoch to weigh, the run is too short", c));
      else if (!sees_satellite(c))
        jsh_check::fail($sformatf(
                        "channel %0d does not see its satellite: prompt %.3g noise %.3g over %0d dumps",
                        c,
                        prompt_power[c],
                        noise_power[c],
                        power_dumps[c]
                        ));
    end
  endfunction

  function string loop_summary();
    return $sformatf(
        "measurement records with C/N0: %0d, phase lock: %0d, code lock: %0d, PLL state: %0d",
        with_cn0,
        with_phase_lock,
        with_code_lock,
        in_pll
    );
  endfunction

  function string summary();
    return $sformatf(
        "matched records: %0d TIC, %0d measurement, %0d dump, %0d status; %0d mismatches",
        matched[REC_TIC],
        matched[REC_MEAS],
        matched[REC_DUMP],
        matched[REC_STATUS],
        mismatches
    );
  endfunction
endclass
