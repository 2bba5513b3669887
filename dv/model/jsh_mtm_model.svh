// Meander and time-mark unit: symbol sync, symbols, pairing, time mark, string lock, FIFO

class jsh_mtm_settings;
  bit [31:0] sync = 32'h1410_00C8;
  bit [31:0] pattern = 32'h3E37_5096;
  bit [31:0] mark = 32'h0000_0203;
  bit [31:0] coh = 32'h0000_AAAA;
endclass

// What one event makes the unit do
class jsh_mtm_outcome;
  bit forwarded = 0;
  chain_event_t cev;
  bit switched = 0;
  sym_switch_t switch_out;
  bit entry_valid = 0;
  bit [31:0] entry;
endclass

class jsh_mtm_channel;
  bit running = 0;
  bit passive = 0;
  bit [GEN_W-1:0] gen = 0;
  int profile = 0;

  // Symbol sync
  int hist[10];
  int compared;
  bit prev_valid;
  longint prev_i;
  longint prev_q;
  bit sync;
  int phase;

  // Symbols, pairing and time mark
  bit open;
  longint sum;
  bit [15:0] index;
  bit any_symbol;
  bit last_symbol;
  int violations[2];
  bit [29:0] shift;
  int fill;
  bit candidate;
  bit lock;
  bit polarity;
  bit [EPOCH_W-1:0] expected;
  int misses;
  bit [EPOCH_W-1:0] epochs;

  // Epoch wrap, phase lock of the open symbol and the sync check
  int wraps;
  bit epoch_high;
  bit phase_lock;
  int unlocked;
  int returns;
  bit return_cause;

  function new();
    clear();
  endfunction

  function void clear();
    foreach (hist[r]) hist[r] = 0;
    compared = 0;
    prev_valid = 0;
    prev_i = 0;
    prev_q = 0;
    sync = 0;
    phase = 0;
    open = 0;
    sum = 0;
    index = 0;
    any_symbol = 0;
    last_symbol = 0;
    violations = '{0, 0};
    shift = 0;
    fill = 0;
    candidate = 0;
    lock = 0;
    polarity = 0;
    expected = 0;
    misses = 0;
    epochs = 0;
    wraps = 0;
    epoch_high = 0;
    phase_lock = 0;
    unlocked = 0;
    returns = 0;
    return_cause = 0;
  endfunction

  // Back to bit sync: the prompt, wrap state, string count and return count stay
  function void return_to_bit_sync(bit cause);
    bit keep_prev_valid = prev_valid;
    longint keep_prev_i = prev_i;
    longint keep_prev_q = prev_q;
    int keep_wraps = wraps;
    bit keep_epoch_high = epoch_high;
    bit [EPOCH_W-1:0] keep_epochs = epochs;
    int keep_returns = returns;
    clear();
    prev_valid = keep_prev_valid;
    prev_i = keep_prev_i;
    prev_q = keep_prev_q;
    wraps = keep_wraps;
    epoch_high = keep_epoch_high;
    epochs = keep_epochs;
    returns = (keep_returns < 15) ? keep_returns + 1 : 15;
    return_cause = cause;
  endfunction

  function mtm_ann_t annotation(bit string_epoch);
    mtm_ann_t ann;
    ann.symbol_sync = sync;
    ann.string_lock = lock;
    ann.polarity = polarity;
    ann.string_epoch = string_epoch;
    ann.string_epoch_count = epochs;
    return ann;
  endfunction
endclass

class jsh_mtm_model;
  localparam int FIFO_DEPTH = 256;

  jsh_mtm_settings settings;
  jsh_mtm_channel channels[NUM_CHANNELS];
  bit [31:0] fifo[$];
  bit overflow = 0;
  int dropped_entries = 0;

  function new();
    settings = new();
    foreach (channels[c]) channels[c] = new();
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

  function bit [3:0] coh_ms(int profile);
    return settings.coh[4*profile+:4];
  endfunction

  // One event from the loop processor, in the order the unit takes them
  function jsh_mtm_outcome take(chain_event_t cev);
    jsh_mtm_outcome out = new();
    jsh_mtm_channel channel;
    corr_acc_t acc;
    bit string_epoch;
    mtm_ann_t zero;
    int r;

    zero = '0;
    out.cev = cev;
    channel = channels[cev.ev.ch];
    if (cev.ev.kind == EV_START) begin
      channel.clear();
      channel.running = 1;
      channel.gen = cev.ev.gen;
      channel.passive = (cev.ev.mode == MODE_CAL);
      channel.profile = int'(cev.ev.profile);
      out.forwarded = 1;
      out.cev.mtm = zero;
      return out;
    end
    if (!channel.running || cev.ev.gen != channel.gen) return out;
    out.forwarded = 1;

    case (cev.ev.kind)
      EV_DUMP: begin
        if (channel.passive) begin
          out.cev.mtm = zero;
        end else if (cev.loop.state == TRK_LOST) begin
          channel.clear();
          out.cev.mtm = zero;
        end else begin
          acc = corr_acc_t'(cev.ev.payload);
          string_epoch = 0;
          if (channel.epoch_high && !cev.ev.epoch[31]) channel.wraps = (channel.wraps + 1) % 5;
          channel.epoch_high = cev.ev.epoch[31];
          r = int'((cev.ev.epoch % 10 + 6 * channel.wraps) % 10);
          if (!channel.sync) begin
            void'(sync_step(channel, cev, acc, r, out));
          end else if (sync_step(channel, cev, acc, r, out)) begin
            return_switch(channel, cev, 0, out);
          end else begin
            symbol_step(channel, cev, acc, r, out, string_epoch);
            if (channel.unlocked == 1000 && out.entry_valid && !string_epoch)
              return_switch(channel, cev, 1, out);
          end
          out.cev.mtm = channel.annotation(string_epoch);
        end
      end
      EV_LATCH: out.cev.mtm = channel.passive ? zero : channel.annotation(0);
      default: begin
        out.cev.mtm = channel.passive ? zero : channel.annotation(0);
        channel.clear();
        channel.running = 0;
        channel.passive = 0;
      end
    endcase
    return out;
  endfunction

  function void return_switch(jsh_mtm_channel channel, chain_event_t cev, bit cause,
                             jsh_mtm_outcome out);
    channel.return_to_bit_sync(cause);
    out.switched = 1;
    out.switch_out.ch = cev.ev.ch;
    out.switch_out.gen = cev.ev.gen;
    out.switch_out.epoch = cev.ev.epoch + 32'd2;
    out.switch_out.coh_ms = 1;
    out.switch_out.sync = 0;
  endfunction

  // Histogram steps and the decision: sync out of sync, and in sync 1 for a contradiction
  function bit sync_step(jsh_mtm_channel channel, chain_event_t cev, corr_acc_t acc, int r,
                         jsh_mtm_outcome out);
    longint p_i;
    longint p_q;
    longint m;
    int shift;
    longint u_i;
    longint u_q;
    longint dot;
    int best;
    int second;
    bit [31:0] k;

    p_i = longint'($signed(acc.p_i));
    p_q = longint'($signed(acc.p_q));
    m = (p_i < 0 ? -p_i : p_i);
    if ((p_q < 0 ? -p_q : p_q) > m) m = (p_q < 0 ? -p_q : p_q);
    shift = bitlen(m) - 15;
    if (shift < 0) shift = 0;
    u_i = p_i >>> shift;
    u_q = p_q >>> shift;
    if (cev.loop.coasted) begin
      channel.prev_valid = 0;
      return 0;
    end
    k = cev.ev.epoch;
    if (!channel.prev_valid) begin
      channel.prev_i = u_i;
      channel.prev_q = u_q;
      channel.prev_valid = 1;
      return 0;
    end
    dot = u_i * channel.prev_i + u_q * channel.prev_q;
    if (dot < 0) channel.hist[r] = sat16(channel.hist[r] + 1);
    channel.compared = sat16(channel.compared + 1);
    channel.prev_i = u_i;
    channel.prev_q = u_q;

    best = 0;
    for (int b = 1; b < 10; b++) if (channel.hist[b] > channel.hist[best]) best = b;
    second = 0;
    for (int b = 0; b < 10; b++) if (b != best && channel.hist[b] > second) second = channel.hist[b];
    if (channel.compared >= int'(settings.sync[15:0]) &&
        channel.hist[best] - second >= int'(settings.sync[23:16]) &&
        16 * channel.hist[best] >= int'(settings.sync[31:24]) * second) begin
      if (channel.sync && channel.hist[channel.phase] != channel.hist[best]) return 1;
      foreach (channel.hist[b]) channel.hist[b] = 0;
      channel.compared = 0;
      if (channel.sync) return 0;
      channel.sync = 1;
      channel.phase = best;
      out.switched = 1;
      out.switch_out.ch = cev.ev.ch;
      out.switch_out.gen = cev.ev.gen;
      out.switch_out.epoch = k + 32'(2 + (best + 7 - r + 10) % 10);
      out.switch_out.coh_ms = coh_ms(channel.profile);
      out.switch_out.sync = 1;
    end
    return 0;
  endfunction

  function void symbol_step(jsh_mtm_channel channel, chain_event_t cev, corr_acc_t acc, int r,
                            jsh_mtm_outcome out, output bit string_epoch);
    bit [31:0] k;
    int position;
    longint p_i;
    bit s;
    bit decided;
    int pairing;
    int errors;
    int tolerance;
    int limit;
    bit found;
    bit found_polarity;

    string_epoch = 0;
    k = cev.ev.epoch;
    position = (r - channel.phase + 10) % 10;
    p_i = cev.loop.coasted ? 0 : longint'($signed(acc.p_i));
    if (position == 0) begin
      channel.sum = p_i;
      channel.open = 1;
      channel.phase_lock = cev.loop.phase_lock;
    end else if (channel.open) begin
      channel.sum += p_i;
      channel.phase_lock &= cev.loop.phase_lock;
    end
    if (position != 9 || !channel.open) return;
    channel.open = 0;
    s = (channel.sum < 0);

    // Pairing
    if (channel.any_symbol && s == channel.last_symbol)
      channel.violations[channel.index[0]] = sat16(channel.violations[channel.index[0]] + 1);
    decided = (channel.violations[0] != channel.violations[1]);
    pairing = (channel.violations[0] < channel.violations[1]) ? 0 : 1;

    // Time mark
    channel.shift = {channel.shift[28:0], s};
    if (channel.fill < 30) channel.fill++;
    found = 0;
    found_polarity = 0;
    tolerance = int'(settings.mark[4:0]);
    if (channel.fill == 30) begin
      errors = $countones(channel.shift ^ settings.pattern[29:0]);
      if (errors <= tolerance) begin
        found = 1;
      end else if (30 - errors <= tolerance) begin
        found = 1;
        found_polarity = 1;
      end
    end

    // String epoch
    if (!channel.lock) begin
      if (found && channel.candidate && k == channel.expected && found_polarity == channel.polarity)
      begin
        channel.lock = 1;
        channel.expected = k + 2000;
        channel.misses = 0;
        string_epoch = 1;
      end else if (found) begin
        channel.candidate = 1;
        channel.polarity = found_polarity;
        channel.expected = k + 2000;
        channel.misses = 0;
        string_epoch = 1;
      end else if (channel.candidate && k == channel.expected) begin
        channel.candidate = 0;
      end
    end else if (k == channel.expected) begin
      if (found && found_polarity == channel.polarity) begin
        channel.expected = k + 2000;
        channel.misses = 0;
        string_epoch = 1;
      end else begin
        channel.misses++;
        limit = (settings.mark[11:8] == 0) ? 1 : int'(settings.mark[11:8]);
        if (channel.misses >= limit) begin
          channel.lock = 0;
          channel.candidate = 0;
          channel.misses = 0;
        end else begin
          channel.expected = k + 2000;
        end
      end
    end
    if (string_epoch) channel.epochs++;

    // FIFO entry with the state after the steps above
    out.entry_valid = 1;
    out.entry = '0;
    out.entry[15:0] = channel.index;
    out.entry[21:16] = 6'(cev.ev.ch);
    out.entry[24] = s ^ channel.polarity;
    out.entry[25] = decided && (int'(channel.index[0]) == pairing);
    out.entry[26] = out.entry[25] ? channel.last_symbol ^ channel.polarity : 1'b0;
    out.entry[27] = channel.lock;
    out.entry[28] = channel.phase_lock;
    out.entry[31] = 1;
    if (fifo.size() < FIFO_DEPTH) fifo.push_back(out.entry);
    else begin
      overflow = 1;
      dropped_entries++;
    end

    channel.last_symbol = s;
    channel.any_symbol = 1;
    channel.index++;
    if (channel.lock) channel.unlocked = 0;
    else if (channel.unlocked < 1000) channel.unlocked++;
  endfunction
endclass
