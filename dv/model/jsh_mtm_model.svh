// Meander and time-mark unit: symbol sync, symbols, time mark, string epochs and the FIFO

typedef struct {
  bit [31:0] sync;
  bit [31:0] pattern;
  bit [31:0] mark;
  bit [31:0] coh;
} jsh_mtm_settings;

// What the unit does with one event it is offered
typedef struct {
  bit forwarded;
  chain_event_t cev;
  bit switched;
  sym_switch_t switch_out;
  bit entry_valid;
  bit [31:0] entry;
} jsh_mtm_outcome;

class jsh_mtm_channel;
  bit running = 0;
  bit [GEN_W-1:0] gen = 0;
  bit passive = 0;

  // Epoch wrap
  int wraps;
  bit top;

  // Sync search and check
  bit prev_valid;
  int prev_i;
  int prev_q;
  int hist[10];
  int compared;
  bit sync;
  int phase;
  int unlocked;
  int returns;
  bit cause;

  // Symbols and pairing
  bit open;
  longint sum;
  bit symbol_phase_lock;
  bit [15:0] index;
  bit have_last;
  bit last_symbol;
  int violations[2];

  // Time mark and string
  bit [29:0] shift;
  int fill;
  bit polarity;
  bit candidate;
  bit lock;
  bit [31:0] expected_epoch;
  int misses;
  bit [31:0] strings;

  function new();
    clear();
  endfunction

  // Everything but running and the generation
  function void clear();
    passive = 0;
    wraps = 0;
    top = 0;
    prev_valid = 0;
    prev_i = 0;
    prev_q = 0;
    foreach (hist[h]) hist[h] = 0;
    compared = 0;
    sync = 0;
    phase = 0;
    unlocked = 0;
    returns = 0;
    cause = 0;
    open = 0;
    sum = 0;
    symbol_phase_lock = 0;
    index = 0;
    have_last = 0;
    last_symbol = 0;
    violations = '{0, 0};
    shift = 0;
    fill = 0;
    polarity = 0;
    candidate = 0;
    lock = 0;
    expected_epoch = 0;
    misses = 0;
    strings = 0;
  endfunction

  function mtm_ann_t annotation(bit string_epoch);
    mtm_ann_t ann;
    ann = '0;
    if (passive) return ann;
    ann.symbol_sync = sync;
    ann.string_lock = lock;
    ann.polarity = polarity;
    ann.string_epoch = string_epoch;
    ann.string_epoch_count = strings;
    return ann;
  endfunction

  function void clear_histogram();
    foreach (hist[h]) hist[h] = 0;
    compared = 0;
  endfunction

  function bit [31:0] status();
    if (passive) return 0;
    return {19'b0, cause, 4'(returns), 4'(phase), candidate, polarity, lock, sync};
  endfunction
endclass

class jsh_mtm_model;
  jsh_mtm_settings settings;
  jsh_mtm_channel channels[NUM_CHANNELS];

  // Symbol FIFO as software reads it, bit 31 set in every entry
  bit [31:0] fifo[$];
  bit overflow = 0;
  int dropped_entries = 0;

  function new();
    settings.sync = 32'h1410_00C8;
    settings.pattern = 32'h3E37_5096;
    settings.mark = 32'h0000_0203;
    settings.coh = 32'h0000_AAAA;
    foreach (channels[c]) channels[c] = new();
  endfunction

  function bit any_running();
    foreach (channels[c]) if (channels[c].running) return 1;
    return 0;
  endfunction

  static function int bitlen(longint unsigned x);
    int n = 0;
    while (x != 0) begin
      n++;
      x >>= 1;
    end
    return n;
  endfunction

  static function int sat16(int x);
    return (x > 65535) ? 65535 : x;
  endfunction

  function void normalize(longint p_i, longint p_q, output int u_i, output int u_q);
    longint unsigned m;
    int sh;
    m = (p_i < 0) ? -p_i : p_i;
    if (((p_q < 0) ? -p_q : p_q) > m) m = (p_q < 0) ? -p_q : p_q;
    sh = bitlen(m) - 15;
    if (sh < 0) sh = 0;
    u_i = int'(p_i >>> sh);
    u_q = int'(p_q >>> sh);
  endfunction

  // Best bin, runner-up and the three rules
  function bit decide(jsh_mtm_channel c, output int best);
    int second = 0;
    best = 0;
    for (int h = 1; h < 10; h++) if (c.hist[h] > c.hist[best]) best = h;
    for (int h = 0; h < 10; h++) if (h != best && c.hist[h] > second) second = c.hist[h];
    return c.compared >= int'(settings.sync[15:0]) &&
        c.hist[best] - second >= int'(settings.sync[23:16]) &&
        16 * c.hist[best] >= int'(settings.sync[31:24]) * second;
  endfunction

  function void offer_entry(bit [31:0] entry);
    if (fifo.size() >= 256) begin
      overflow = 1;
      dropped_entries++;
    end else begin
      fifo.push_back(entry);
    end
  endfunction

  // Time mark and string lock at a complete symbol, 1 for an accepted mark
  function bit judge_mark(jsh_mtm_channel c, bit [31:0] k);
    int errors;
    bit found;
    bit found_polarity;
    int limit;
    found = 0;
    found_polarity = 0;
    if (c.fill == 30) begin
      errors = $countones(c.shift ^ settings.pattern[29:0]);
      if (errors <= int'(settings.mark[4:0])) found = 1;
      else if (30 - errors <= int'(settings.mark[4:0])) begin
        found = 1;
        found_polarity = 1;
      end
    end

    if (c.lock) begin
      if (k != c.expected_epoch) return 0;
      if (found && found_polarity == c.polarity) begin
        c.expected_epoch = k + 2000;
        c.misses = 0;
        return 1;
      end
      limit = (settings.mark[11:8] == 0) ? 1 : int'(settings.mark[11:8]);
      c.misses++;
      if (c.misses >= limit) begin
        c.lock = 0;
        c.candidate = 0;
        c.misses = 0;
      end else begin
        c.expected_epoch = k + 2000;
      end
      return 0;
    end

    if (found) begin
      if (c.candidate && k == c.expected_epoch && found_polarity == c.polarity) c.lock = 1;
      else begin
        c.candidate = 1;
        c.polarity = found_polarity;
      end
      c.expected_epoch = k + 2000;
      c.misses = 0;
      return 1;
    end
    if (c.candidate && k == c.expected_epoch) c.candidate = 0;
    return 0;
  endfunction

  // Cleared as at a start but for the previous prompt, the wrap state, the string count and
  // the return count, with a switch back to 1 ms windows
  function void return_to_bit_sync(jsh_mtm_channel c, chain_event_t cev, bit cause,
                                   ref jsh_mtm_outcome outcome);
    bit prev_valid = c.prev_valid;
    int prev_i = c.prev_i;
    int prev_q = c.prev_q;
    int wraps = c.wraps;
    bit top = c.top;
    bit [31:0] strings = c.strings;
    int returns = c.returns;
    c.clear();
    c.prev_valid = prev_valid;
    c.prev_i = prev_i;
    c.prev_q = prev_q;
    c.wraps = wraps;
    c.top = top;
    c.strings = strings;
    c.returns = (returns < 15) ? returns + 1 : 15;
    c.cause = cause;
    outcome.switched = 1;
    outcome.switch_out.ch = cev.ev.ch;
    outcome.switch_out.gen = cev.ev.gen;
    outcome.switch_out.epoch = cev.ev.epoch + 2;
    outcome.switch_out.coh_ms = 4'd1;
    outcome.switch_out.sync = 0;
  endfunction

  // A dump of an active channel
  function void dump(jsh_mtm_channel c, chain_event_t cev, ref jsh_mtm_outcome outcome);
    corr_acc_t acc;
    bit [31:0] k;
    int r;
    int pos;
    longint p_i;
    longint p_q;
    int u_i;
    int u_q;
    int best;
    bit symbol;
    bit bit_valid;
    bit bit_value;
    bit accepted;
    bit was_sync;
    bit compared;
    int q;

    acc = cev.ev.payload;
    p_i = longint'(acc.p_i);
    p_q = longint'(acc.p_q);
    k = cev.ev.epoch;

    // Residue on the extended epoch count, 2^32 being 6 modulo 10
    if (c.top && !k[31]) c.wraps = (c.wraps + 1) % 5;
    c.top = k[31];
    r = (int'(k % 10) + 6 * c.wraps) % 10;

    // Sign changes, before and in sync
    was_sync = c.sync;
    normalize(p_i, p_q, u_i, u_q);
    compared = 0;
    if (cev.loop.coasted) begin
      c.prev_valid = 0;
    end else begin
      if (c.prev_valid) begin
        if (longint'(u_i) * c.prev_i + longint'(u_q) * c.prev_q < 0) c.hist[r] = sat16(c.hist[r] + 1);
        c.compared = sat16(c.compared + 1);
        compared = 1;
      end
      c.prev_i = u_i;
      c.prev_q = u_q;
      c.prev_valid = 1;
    end

    // Sync decision, or the check of the phase held
    if (compared && decide(c, best)) begin
      if (!c.sync) begin
        c.sync = 1;
        c.phase = best;
        c.clear_histogram();
        outcome.switched = 1;
        outcome.switch_out.ch = cev.ev.ch;
        outcome.switch_out.gen = cev.ev.gen;
        outcome.switch_out.epoch = k + 2 + 32'((best + 17 - r) % 10);
        outcome.switch_out.coh_ms = settings.coh[4*cev.ev.profile+:4];
        outcome.switch_out.sync = 1;
      end else if (c.hist[c.phase] == c.hist[best]) begin
        c.clear_histogram();
      end else begin
        return_to_bit_sync(c, cev, 0, outcome);
        return;
      end
    end
    if (!was_sync) return;

    // Symbol sums and their phase lock
    pos = (r - c.phase + 10) % 10;
    if (cev.loop.coasted) p_i = 0;
    if (pos == 0) begin
      c.sum = p_i;
      c.open = 1;
      c.symbol_phase_lock = cev.loop.phase_lock;
    end else if (c.open) begin
      c.sum += p_i;
      c.symbol_phase_lock &= cev.loop.phase_lock;
    end
    if (pos != 9 || !c.open) return;
    c.open = 0;
    symbol = (c.sum < 0);

    // Pairing
    if (c.have_last && symbol == c.last_symbol)
      c.violations[c.index[0]] = sat16(c.violations[c.index[0]] + 1);
    bit_valid = 0;
    if (c.violations[0] != c.violations[1]) begin
      q = (c.violations[0] < c.violations[1]) ? 0 : 1;
      bit_valid = (int'(c.index[0]) == q);
    end

    // Time mark
    c.shift = {c.shift[28:0], symbol};
    if (c.fill < 30) c.fill++;
    accepted = judge_mark(c, k);
    if (accepted) begin
      c.strings++;
      outcome.cev.mtm.string_epoch = 1;
    end

    // FIFO entry
    bit_value = bit_valid ? (c.last_symbol ^ c.polarity) : 1'b0;
    outcome.entry_valid = 1;
    outcome.entry = {1'b1, 2'b0, c.symbol_phase_lock, c.lock, bit_value, bit_valid,
                     symbol ^ c.polarity, 2'b0, 6'(cev.ev.ch), c.index};
    offer_entry(outcome.entry);

    c.last_symbol = symbol;
    c.have_last = 1;
    c.index++;

    // String limit, 5 strings without lock
    c.unlocked = c.lock ? 0 : ((c.unlocked < 1000) ? c.unlocked + 1 : 1000);
    if (c.unlocked == 1000 && !accepted) return_to_bit_sync(c, cev, 1, outcome);
  endfunction

  // One event as the unit takes it
  function jsh_mtm_outcome take(chain_event_t cev);
    jsh_mtm_outcome outcome;
    jsh_mtm_channel c;
    bit string_epoch;

    outcome.forwarded = 0;
    outcome.cev = cev;
    outcome.cev.mtm = '0;
    outcome.switched = 0;
    outcome.switch_out = '0;
    outcome.entry_valid = 0;
    outcome.entry = 0;
    if (int'(cev.ev.ch) >= NUM_CHANNELS) return outcome;
    c = channels[cev.ev.ch];

    // Stale generations and events of idle channels
    if (cev.ev.kind == EV_START) begin
      if (c.running && cev.ev.gen != c.gen) return outcome;
    end else if (!c.running || cev.ev.gen != c.gen) begin
      return outcome;
    end
    outcome.forwarded = 1;

    case (cev.ev.kind)
      EV_START: begin
        c.clear();
        c.running = 1;
        c.gen = cev.ev.gen;
        c.passive = (cev.ev.mode == MODE_CAL);
      end
      EV_DUMP: begin
        if (!c.passive && cev.loop.state == TRK_LOST) c.clear();
        else if (!c.passive) dump(c, cev, outcome);
        string_epoch = outcome.cev.mtm.string_epoch;
        outcome.cev.mtm = c.annotation(string_epoch);
      end
      EV_LATCH: outcome.cev.mtm = c.annotation(0);
      EV_STOP: begin
        outcome.cev.mtm = c.annotation(0);
        c.clear();
        c.running = 0;
      end
    endcase
    return outcome;
  endfunction
endclass
