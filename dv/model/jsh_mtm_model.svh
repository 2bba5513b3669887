// Meander and time-mark unit: symbol sync, symbols, pairing, time mark and the symbol FIFO

class jsh_mtm_settings;
  bit [15:0] sync_min = 200;
  bit [7:0] sync_margin = 16;
  bit [7:0] sync_ratio = 20;
  bit [29:0] pattern = 30'h3E37_5096;
  bit [4:0] tolerance = 3;
  bit [3:0] miss_limit = 2;
  bit [15:0] coh = 16'hAAAA;

  function bit [31:0] sync_word();
    return {sync_ratio, sync_margin, sync_min};
  endfunction

  function bit [31:0] mark_word();
    return {20'b0, miss_limit, 3'b0, tolerance};
  endfunction
endclass

// One offered FIFO entry and the event that made it
class jsh_mtm_entry;
  bit [31:0] word;
  int event_number;
endclass

class jsh_mtm_channel;
  localparam int NUM_PHASES_MTM = 10;

  int ch;
  jsh_mtm_settings settings;

  bit running = 0;
  bit passive = 0;
  bit [GEN_W-1:0] gen = 0;
  bit started = 0;

  // Symbol sync
  bit prev_valid;
  int prev_i;
  int prev_q;
  int hist[NUM_PHASES_MTM];
  int compared;
  bit sync;
  int phase;

  // Symbols and pairing
  bit open;
  int sum;
  bit [15:0] index;
  bit last_symbol;
  int violations[2];

  // Time mark and string
  bit [29:0] shift;
  int fill;
  bit polarity;
  bit candidate;
  bit lock;
  bit [31:0] expect_epoch;
  int misses;
  bit [31:0] strings;

  // Results of the last dump
  bit string_epoch;
  bit switch_valid;
  sym_switch_t switch_out;
  bit symbol_valid;
  bit [31:0] symbol_entry;

  function new(int ch, jsh_mtm_settings settings);
    this.ch = ch;
    this.settings = settings;
    clear();
  endfunction

  function void clear();
    prev_valid = 0;
    prev_i = 0;
    prev_q = 0;
    foreach (hist[b]) hist[b] = 0;
    compared = 0;
    sync = 0;
    phase = 0;
    open = 0;
    sum = 0;
    index = 0;
    last_symbol = 0;
    violations = '{0, 0};
    shift = 0;
    fill = 0;
    polarity = 0;
    candidate = 0;
    lock = 0;
    expect_epoch = 0;
    misses = 0;
    strings = 0;
  endfunction

  static function int sat16(int value);
    return (value > 65535) ? 65535 : value;
  endfunction

  static function int bitlen(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function mtm_ann_t annotation();
    mtm_ann_t ann;
    ann = '0;
    if (!running || passive) return ann;
    ann.symbol_sync = sync;
    ann.string_lock = lock;
    ann.polarity = polarity;
    ann.string_epoch = string_epoch;
    ann.string_epoch_count = strings;
    return ann;
  endfunction

  function bit [31:0] status();
    return {24'b0, 4'(phase), candidate, polarity, lock, sync};
  endfunction

  function void start(bit [GEN_W-1:0] gen, bit is_cal);
    clear();
    this.gen = gen;
    running = 1;
    started = 1;
    passive = is_cal;
  endfunction

  function void stop();
    clear();
    running = 0;
  endfunction

  // Sync steps of one dump
  function void sync_dump(bit [31:0] epoch, int p_i, int p_q, bit coasted, int profile);
    longint m;
    int shift_by;
    int u_i;
    int u_q;
    longint dot;
    int r;
    int best;
    int second;
    r = int'(epoch % 10);

    // Normalize
    m = (p_i < 0) ? -longint'(p_i) : longint'(p_i);
    if (p_q < 0 && -longint'(p_q) > m) m = -longint'(p_q);
    if (p_q >= 0 && longint'(p_q) > m) m = longint'(p_q);
    shift_by = bitlen(m) - 15;
    if (shift_by < 0) shift_by = 0;
    u_i = p_i >>> shift_by;
    u_q = p_q >>> shift_by;

    if (coasted) begin
      prev_valid = 0;
      return;
    end

    // Compare with the previous prompt
    if (!prev_valid) begin
      prev_valid = 1;
      prev_i = u_i;
      prev_q = u_q;
      return;
    end
    dot = longint'(u_i) * longint'(prev_i) + longint'(u_q) * longint'(prev_q);
    if (dot < 0) hist[r] = sat16(hist[r] + 1);
    compared = sat16(compared + 1);
    prev_i = u_i;
    prev_q = u_q;

    // Decision
    best = 0;
    for (int b = 1; b < NUM_PHASES_MTM; b++) if (hist[b] > hist[best]) best = b;
    second = 0;
    for (int b = 0; b < NUM_PHASES_MTM; b++) if (b != best && hist[b] > second) second = hist[b];
    if (compared < int'(settings.sync_min)) return;
    if (hist[best] - second < int'(settings.sync_margin)) return;
    if (16 * hist[best] < int'(settings.sync_ratio) * second) return;

    sync = 1;
    phase = best;
    switch_valid = 1;
    switch_out.ch = CH_W'(ch);
    switch_out.gen = gen;
    switch_out.epoch = epoch + 32'(2 + (phase + 7 - r + 10) % 10);
    switch_out.coh_ms = settings.coh[4*profile+:4];
    switch_out.sync = 1;
  endfunction

  // Symbol steps of one dump after sync
  function void symbol_dump(bit [31:0] epoch, int p_i, bit coasted);
    int position;
    int value;
    bit symbol;
    int errors;
    bit found;
    bit found_polarity;
    bit decided;
    int pairing;
    bit bit_valid;
    bit bit_value;
    int limit;

    position = (int'(epoch % 10) - phase + 10) % 10;
    value = coasted ? 0 : p_i;
    if (position == 0) begin
      sum  = value;
      open = 1;
    end else if (open) begin
      sum += value;
    end
    if (position != 9 || !open) return;
    open   = 0;
    symbol = (sum < 0);

    // Pairing
    if (index != 0 && symbol == last_symbol)
      violations[index[0]] = sat16(violations[index[0]] + 1);

    // Time-mark correlation
    shift = {shift[28:0], symbol};
    if (fill < 30) fill++;
    found = 0;
    found_polarity = 0;
    if (fill == 30) begin
      errors = $countones(shift ^ settings.pattern);
      if (errors <= int'(settings.tolerance)) begin
        found = 1;
      end else if (30 - errors <= int'(settings.tolerance)) begin
        found = 1;
        found_polarity = 1;
      end
    end

    // String epoch
    if (!lock) begin
      if (found && epoch == expect_epoch && candidate && found_polarity == polarity) begin
        lock = 1;
        expect_epoch = epoch + 2000;
        misses = 0;
        accept();
      end else if (found) begin
        candidate = 1;
        polarity = found_polarity;
        expect_epoch = epoch + 2000;
        misses = 0;
        accept();
      end else if (epoch == expect_epoch && candidate) begin
        candidate = 0;
      end
    end else if (epoch == expect_epoch) begin
      if (found && found_polarity == polarity) begin
        expect_epoch = epoch + 2000;
        misses = 0;
        accept();
      end else begin
        misses++;
        limit = (settings.miss_limit == 0) ? 1 : int'(settings.miss_limit);
        if (misses >= limit) begin
          lock = 0;
          candidate = 0;
          misses = 0;
        end else begin
          expect_epoch = epoch + 2000;
        end
      end
    end

    // FIFO entry
    decided = (violations[0] != violations[1]);
    pairing = (violations[0] < violations[1]) ? 0 : 1;
    bit_valid = decided && (int'(index[0]) == pairing);
    bit_value = bit_valid ? (last_symbol ^ polarity) : 1'b0;
    symbol_valid = 1;
    symbol_entry = {1'b1, 3'b0, lock, bit_value, bit_valid, symbol ^ polarity, 2'b0, 6'(ch), index};

    last_symbol = symbol;
    index++;
  endfunction

  function void accept();
    string_epoch = 1;
    strings++;
  endfunction

  // One dump of a running, tracking channel
  function void dump(bit [31:0] epoch, int p_i, int p_q, bit coasted, bit lost, int profile);
    string_epoch = 0;
    switch_valid = 0;
    symbol_valid = 0;
    if (passive) return;
    if (lost) begin
      clear();
      return;
    end
    if (!sync) sync_dump(epoch, p_i, p_q, coasted, profile);
    else symbol_dump(epoch, p_i, coasted);
  endfunction
endclass

// The unit: event filter, annotations, switches, FIFO and register window
class jsh_mtm_model;
  jsh_mtm_settings settings;
  jsh_mtm_channel channels[NUM_CHANNELS];

  // Entries offered to the FIFO in order; an entry offered while it holds 256 is dropped
  jsh_mtm_entry fifo[$];
  int fifo_depth = 256;
  bit overflow = 0;
  int dropped = 0;
  int events_in = 0;
  int entries_offered = 0;
  int switches = 0;
  int accepted_marks = 0;

  function new();
    settings = new();
    foreach (channels[c]) channels[c] = new(c, settings);
  endfunction

  function bit any_running();
    foreach (channels[c]) if (channels[c].running) return 1;
    return 0;
  endfunction

  // Returns 0 when the event is dropped. The forwarded event, the switch and the entry
  // are the outputs.
  function bit event_in(chain_event_t in_event, output chain_event_t out_event,
                        output bit switch_valid, output sym_switch_t switch_out);
    jsh_mtm_channel channel;
    int ch;
    jsh_mtm_entry entry;
    switch_valid = 0;
    switch_out = '0;
    out_event = in_event;
    ch = int'(in_event.ev.ch);
    if (ch >= NUM_CHANNELS) return 0;
    channel = channels[ch];
    if (in_event.ev.kind != EV_START &&
        (!channel.running || channel.gen != in_event.ev.gen))
      return 0;
    events_in++;

    case (in_event.ev.kind)
      EV_START: begin
        channel.start(in_event.ev.gen, in_event.ev.mode == MODE_CAL);
        out_event.mtm = '0;
      end
      EV_DUMP: begin
        channel.dump(in_event.ev.epoch, payload_p_i(in_event), payload_p_q(in_event),
                     in_event.loop.coasted, in_event.loop.state == TRK_LOST,
                     int'(in_event.ev.profile));
        out_event.mtm = channel.annotation();
        if (channel.switch_valid) begin
          switch_valid = 1;
          switch_out = channel.switch_out;
          switches++;
        end
        if (channel.string_epoch) accepted_marks++;
        if (channel.symbol_valid) begin
          entries_offered++;
          entry = new();
          entry.word = channel.symbol_entry;
          entry.event_number = events_in;
          if (fifo.size() >= fifo_depth) begin
            overflow = 1;
            dropped++;
          end else begin
            fifo.push_back(entry);
          end
        end
        channel.string_epoch = 0;
      end
      EV_LATCH: out_event.mtm = channel.annotation();
      EV_STOP: begin
        out_event.mtm = channel.annotation();
        channel.stop();
      end
      default: ;
    endcase
    return 1;
  endfunction

  // Calls of the channel model, which has no chain events of its own
  function void channel_start(int ch, bit [GEN_W-1:0] gen, int mode, int profile);
    chain_event_t ce;
    chain_event_t out_event;
    bit switch_valid;
    sym_switch_t switch_out;
    ce = '0;
    ce.ev.kind = EV_START;
    ce.ev.ch = CH_W'(ch);
    ce.ev.gen = gen;
    ce.ev.mode = ch_mode_e'(mode);
    ce.ev.profile = PROFILE_W'(profile);
    void'(event_in(ce, out_event, switch_valid, switch_out));
  endfunction

  function void channel_stop(int ch, bit [GEN_W-1:0] gen);
    chain_event_t ce;
    chain_event_t out_event;
    bit switch_valid;
    sym_switch_t switch_out;
    ce = '0;
    ce.ev.kind = EV_STOP;
    ce.ev.ch = CH_W'(ch);
    ce.ev.gen = gen;
    void'(event_in(ce, out_event, switch_valid, switch_out));
  endfunction

  // Returns the annotation of the dump; a switch comes out when sync is declared
  function mtm_ann_t channel_dump(int ch, bit [GEN_W-1:0] gen, int profile, bit [31:0] epoch,
                                  longint p_i, longint p_q, bit lost, bit coasted,
                                  output bit switch_valid, output sym_switch_t switch_out);
    chain_event_t ce;
    chain_event_t out_event;
    corr_acc_t acc;
    ce = '0;
    acc = '0;
    ce.ev.kind = EV_DUMP;
    ce.ev.ch = CH_W'(ch);
    ce.ev.gen = gen;
    ce.ev.profile = PROFILE_W'(profile);
    ce.ev.epoch = epoch;
    acc.p_i = ACC_W'(p_i);
    acc.p_q = ACC_W'(p_q);
    ce.ev.payload = acc;
    ce.loop.state = lost ? TRK_LOST : TRK_PULL_IN;
    ce.loop.coasted = coasted;
    if (!event_in(ce, out_event, switch_valid, switch_out)) return '0;
    return out_event.mtm;
  endfunction

  static function int payload_p_i(chain_event_t in_event);
    corr_acc_t acc;
    acc = corr_acc_t'(in_event.ev.payload);
    return int'(acc.p_i);
  endfunction

  static function int payload_p_q(chain_event_t in_event);
    corr_acc_t acc;
    acc = corr_acc_t'(in_event.ev.payload);
    return int'(acc.p_q);
  endfunction

  // Register window, by offset: the response to a write and its effect
  function void reg_write(bit [15:0] offset, bit [31:0] data, output bit error,
                          output bit refused);
    error   = 0;
    refused = 0;
    if (offset <= 16'h00C && offset[1:0] == 0 && any_running()) refused = 1;
    else if (offset != 16'h014 && offset > 16'h00C && !is_channel_offset(offset)) error = 1;
    else apply_write(offset, data);
  endfunction

  function bit is_channel_offset(bit [15:0] offset);
    return offset >= 16'h100 && offset < 16'h100 + 4 * NUM_CHANNELS && offset[1:0] == 0;
  endfunction

  function void apply_write(bit [15:0] offset, bit [31:0] data);
    case (offset)
      16'h000: {settings.sync_ratio, settings.sync_margin, settings.sync_min} = data;
      16'h004: settings.pattern = data[29:0];
      16'h008: begin
        settings.tolerance  = data[4:0];
        settings.miss_limit = data[11:8];
      end
      16'h00C: settings.coh = data[15:0];
      16'h014: if (data[16]) overflow = 0;
      default: ;
    endcase
  endfunction

  function bit [31:0] settings_read(bit [15:0] offset);
    case (offset)
      16'h000: return settings.sync_word();
      16'h004: return {2'b0, settings.pattern};
      16'h008: return settings.mark_word();
      16'h00C: return {16'b0, settings.coh};
      default: return 0;
    endcase
  endfunction

  function bit [31:0] channel_status(int ch);
    if (ch >= NUM_CHANNELS || !channels[ch].started) return 0;
    return channels[ch].status();
  endfunction
endclass
