// Record checks for runs where the design may drop records or break a band's time base

class jsh_error_checker;
  jsh_env env;

  // Drops may only show as sequence gaps when lossy is set
  bit lossy = 0;
  bit seq_started = 0;
  longint unsigned last_seq = 0;
  longint unsigned gaps = 0;
  longint unsigned skipped = 0;
  longint unsigned written = 0;
  longint unsigned tic_records[NUM_BANDS];
  int matched = 0;
  int mismatches = 0;

  // Records of a band whose sample lies in this window may carry the old or the new generation
  bit tbgen_window[NUM_BANDS];
  longint unsigned tbgen_from[NUM_BANDS];
  longint unsigned tbgen_to[NUM_BANDS];
  bit [7:0] tbgen_old[NUM_BANDS];

  jsh_record seen[NUM_CHANNELS][$];

  function new(jsh_env env);
    this.env = env;
    foreach (tic_records[b]) begin
      tic_records[b] = 0;
      tbgen_window[b] = 0;
    end
  endfunction

  function void restart();
    seq_started = 0;
    last_seq = 0;
    gaps = 0;
    skipped = 0;
    written = 0;
    foreach (tic_records[b]) begin
      tic_records[b] = 0;
      tbgen_window[b] = 0;
    end
    foreach (seen[c]) seen[c].delete();
  endfunction

  function void open_tbgen_window(int band, longint unsigned from_sample, longint unsigned to_sample,
                                  bit [7:0] old_gen);
    tbgen_window[band] = 1;
    tbgen_from[band] = from_sample;
    tbgen_to[band] = to_sample;
    tbgen_old[band] = old_gen;
  endfunction

  // The generation may step several times during one break, once per sample that reports drops
  function bit gen_allowed(int band, longint unsigned sample, bit [7:0] gen);
    if (!tbgen_window[band] || sample < tbgen_from[band] || sample > tbgen_to[band]) return 0;
    return 8'(gen - tbgen_old[band]) <= 8'(env.model.bands[band].tbgen - tbgen_old[band]);
  endfunction

  // Sequence numbers rise by one per record formed, so a gap is a drop
  function void take(jsh_record record);
    rec_hdr_t header;
    longint unsigned seq;
    header = record.header();
    seq = longint'(header.seq);
    if (!seq_started) begin
      if (seq != 0 && !lossy)
        jsh_check::fail($sformatf("first record has sequence %0d: %s", seq, record.sprint()));
      gaps += seq;
    end else if (seq <= last_seq) begin
      jsh_check::fail($sformatf("sequence %0d after %0d: %s", seq, last_seq, record.sprint()));
    end else if (seq != last_seq + 1) begin
      if (!lossy)
        jsh_check::fail($sformatf("sequence %0d after %0d with no drop allowed", seq, last_seq));
      gaps += seq - last_seq - 1;
    end
    seq_started = 1;
    last_seq = seq;
    written++;

    if (header.rtype == REC_TIC) take_tic(record);
    else if (header.ch < NUM_CHANNELS) seen[header.ch].push_back(record);
    else jsh_check::fail($sformatf("record of an unknown channel: %s", record.sprint()));
  endfunction

  // TIC records go to the scoreboard, with its counters moved past any dropped TIC
  function void take_tic(jsh_record record);
    int band;
    longint unsigned tic;
    longint unsigned sample;
    bit [7:0] saved[NUM_BANDS];
    band = int'(record.words[0][40]);
    if (band >= NUM_BANDS || record.words.size() != REC_TIC_WORDS) begin
      jsh_check::fail($sformatf("malformed TIC record: %s", record.sprint()));
      return;
    end
    tic = env.model.bands[band].order_of(longint'(record.words[1][31:0]));
    if (lossy && tic > env.scoreboard.next_tic[band]) env.scoreboard.next_tic[band] = tic;
    sample = env.model.bands[band].ordered_tic_sample(tic);
    foreach (saved[b]) begin
      saved[b] = env.model.bands[b].tbgen;
      if (gen_allowed(b, sample, record.words[1][32+8*b+:8]))
        env.model.bands[b].tbgen = record.words[1][32+8*b+:8];
    end
    if (record.words[0][39:32] != env.model.bands[band].tbgen)
      jsh_check::fail($sformatf("TIC %0d header and word 1 disagree on the generation", tic));
    env.scoreboard.take_tic(record);
    foreach (saved[b]) env.model.bands[b].tbgen = saved[b];
    tic_records[band]++;
  endfunction

  function void compare_all();
    foreach (seen[c]) compare_channel(c);
  endfunction

  function void compare_channel(int ch);
    jsh_record want;
    jsh_record got;
    string difference;
    int band;
    while (seen[ch].size() > 0 && env.model.channels[ch].expected.size() > 0) begin
      want = env.model.channels[ch].expected[0];
      got = seen[ch][0];
      band = int'(want.words[0][40]);
      if (gen_allowed(band, want.sample, got.words[0][39:32])) want.masks[0][39:32] = '0;
      difference = want.compare(got);
      if (difference == "") begin
        void'(env.model.channels[ch].expected.pop_front());
        void'(seen[ch].pop_front());
        matched++;
        env.scoreboard.check_integral(ch, got, (want.rtype() == REC_MEAS) ? want.sample : '1);
        if (got.rtype() == REC_DUMP && env.scoreboard.dump_file != 0)
          env.scoreboard.write_dump(ch, got);
      end else if (lossy && skipped < gaps) begin
        // The expected record was dropped, so the next one must match
        void'(env.model.channels[ch].expected.pop_front());
        skipped++;
      end else begin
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
        void'(env.model.channels[ch].expected.pop_front());
        void'(seen[ch].pop_front());
      end
    end
  endfunction

  // Every record the model formed is either in memory or counted as dropped
  function void final_check(longint unsigned final_index[NUM_BANDS], longint unsigned dropped);
    longint unsigned missing;
    longint tics;
    compare_all();
    missing = skipped;
    foreach (env.model.channels[c]) begin
      if (env.model.channels[c].running)
        jsh_check::fail($sformatf("channel %0d still runs in the model at the end", c));
      missing += env.model.channels[c].expected.size();
      if (!lossy && env.model.channels[c].expected.size() > 0)
        jsh_check::fail($sformatf(
                        "channel %0d: %0d records missing, first %s",
                        c,
                        env.model.channels[c].expected.size(),
                        env.model.channels[c].expected[0].sprint()
                        ));
      if (seen[c].size() > 0)
        jsh_check::fail($sformatf(
                        "channel %0d: %0d records beyond the model, first %s",
                        c,
                        seen[c].size(),
                        seen[c][0].sprint()
                        ));
    end
    // A TIC among the last BLANK_DELAY samples has no count and no record yet
    foreach (env.model.bands[b]) begin
      tics = longint'(env.model.bands[b].tics_below((final_index[b] > BLANK_DELAY) ?
                                                     final_index[b] - BLANK_DELAY : 0));
      if (tic_records[b] > longint'(tics))
        jsh_check::fail($sformatf("band %0d: %0d TIC records for %0d TICs", b, tic_records[b], tics
                        ));
      else missing += longint'(tics) - tic_records[b];
    end
    if (dropped < gaps)
      jsh_check::fail($sformatf("REC_DROPPED %0d below the %0d sequence gaps", dropped, gaps));
    if (missing != dropped)
      jsh_check::fail($sformatf(
                      "%0d records of the model are missing from memory but REC_DROPPED is %0d",
                      missing,
                      dropped
                      ));
    $display("records: %0d written, %0d matched, %0d in sequence gaps, %0d dropped in all",
             written, matched, gaps, dropped);
  endfunction
endclass
