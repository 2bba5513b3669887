// Model of the meander and time mark chapter, one event at a time
package mtm_model_pkg;
  import jsh_pkg::*;

  localparam int PHASES = 10;
  localparam int MARK = 30;
  localparam int FIFO_DEPTH = 256;
  localparam int STRING_LIMIT = 1000;

  typedef struct {
    bit passive;
    bit prev_valid;
    int prev_i;
    int prev_q;
    int hist[PHASES];
    int compared;
    bit sync;
    int phase;
    bit open;
    longint sum;
    int index;
    bit last_symbol;
    int viol[2];
    bit [MARK-1:0] shift;
    int fill;
    bit polarity;
    bit candidate;
    bit lock;
    bit [31:0] expect_epoch;
    int miss;
    bit [31:0] strings;
    int wraps;
    bit epoch_high;
    bit phase_lock;
    int unlocked;
    int returns;
    bit return_cause;
  } channel_t;

  typedef struct {
    bit forwarded;
    mtm_ann_t ann;
    bit switch_valid;
    sym_switch_t switch_value;
    bit entry_valid;
    logic [31:0] entry;
    bit accepted;
  } result_t;

  class mtm_model;
    int sync_min = 200;
    int sync_margin = 16;
    int sync_ratio = 20;
    bit [MARK-1:0] pattern = 30'h3E37_5096;
    int tolerance = 3;
    int miss_limit = 2;
    int coh[NUM_PROFILES] = '{10, 10, 10, 10};

    // Phase that the testbench forces onto the next sync decision, -1 for none.
    // Only the phase held changes, the switch still follows the best bin.
    int forced_phase = -1;

    bit running[NUM_CHANNELS];
    int gen[NUM_CHANNELS];
    channel_t chan[NUM_CHANNELS];

    // Entries the FIFO holds, when the testbench does not read meanwhile
    int fifo_level;
    bit allow_overflow;
    int overflows;

    function new();
      foreach (running[c]) begin
        running[c] = 0;
        gen[c] = 0;
        clear(c);
      end
      fifo_level = 0;
      allow_overflow = 0;
      overflows = 0;
    endfunction

    function void clear(int c);
      channel_t empty;
      empty.passive = 0;
      empty.prev_valid = 0;
      empty.prev_i = 0;
      empty.prev_q = 0;
      foreach (empty.hist[b]) empty.hist[b] = 0;
      empty.compared = 0;
      empty.sync = 0;
      empty.phase = 0;
      empty.open = 0;
      empty.sum = 0;
      empty.index = 0;
      empty.last_symbol = 0;
      empty.viol[0] = 0;
      empty.viol[1] = 0;
      empty.shift = '0;
      empty.fill = 0;
      empty.polarity = 0;
      empty.candidate = 0;
      empty.lock = 0;
      empty.expect_epoch = '0;
      empty.miss = 0;
      empty.strings = '0;
      empty.wraps = 0;
      empty.epoch_high = 0;
      empty.phase_lock = 0;
      empty.unlocked = 0;
      empty.returns = 0;
      empty.return_cause = 0;
      chan[c] = empty;
    endfunction

    static function int bitlen(longint x);
      int n = 0;
      while (x > 0) begin
        n++;
        x = x >> 1;
      end
      return n;
    endfunction

    static function int sat16(int x);
      return (x > 65535) ? 65535 : x;
    endfunction

    static function int popcount(bit [MARK-1:0] x);
      int n = 0;
      for (int b = 0; b < MARK; b++) n += x[b];
      return n;
    endfunction

    function mtm_ann_t annotation(int c);
      mtm_ann_t ann = '0;
      if (!chan[c].passive) begin
        ann.symbol_sync = chan[c].sync;
        ann.string_lock = chan[c].lock;
        ann.polarity = chan[c].polarity;
        ann.string_epoch_count = chan[c].strings;
      end
      return ann;
    endfunction

    function result_t process(chain_event_t cev);
      result_t res;
      int c = int'(cev.ev.ch);
      res.forwarded = 0;
      res.ann = '0;
      res.switch_valid = 0;
      res.switch_value = '0;
      res.entry_valid = 0;
      res.entry = '0;
      res.accepted = 0;
      if (c >= NUM_CHANNELS) return res;
      if (cev.ev.kind != EV_START && (!running[c] || gen[c] != int'(cev.ev.gen))) return res;
      res.forwarded = 1;
      unique case (cev.ev.kind)
        EV_START: begin
          running[c] = 1;
          gen[c] = int'(cev.ev.gen);
          clear(c);
          chan[c].passive = (cev.ev.mode == MODE_CAL);
        end
        EV_STOP: begin
          res.ann = annotation(c);
          running[c] = 0;
          clear(c);
        end
        EV_LATCH: res.ann = annotation(c);
        EV_DUMP: begin
          dump(cev, res);
          res.ann = annotation(c);
          res.ann.string_epoch = res.accepted;
        end
        default:  ;
      endcase
      return res;
    endfunction

    function void dump(chain_event_t cev, inout result_t res);
      int c = int'(cev.ev.ch);
      corr_acc_t acc = corr_acc_t'(cev.ev.payload);
      int pi = int'(acc.p_i);
      int pq = int'(acc.p_q);
      bit [31:0] k = cev.ev.epoch;
      int r;
      int best;
      bit holds;
      if (chan[c].passive) return;
      if (cev.loop.state == TRK_LOST) begin
        clear(c);
        return;
      end

      // Epoch wrap
      if (chan[c].epoch_high && !k[31]) chan[c].wraps = (chan[c].wraps + 1) % 5;
      chan[c].epoch_high = k[31];
      r = int'((k % 10 + 6 * chan[c].wraps) % 10);

      histogram_steps(cev, pi, pq, r, holds, best);
      if (!chan[c].sync) begin
        if (holds) begin
          int gap = ((best + 7 - r) % 10 + 10) % 10;
          chan[c].sync  = 1;
          chan[c].phase = (forced_phase >= 0) ? forced_phase : best;
          forced_phase  = -1;
          clear_histogram(c);
          res.switch_valid = 1;
          res.switch_value.ch = cev.ev.ch;
          res.switch_value.gen = cev.ev.gen;
          res.switch_value.epoch = k + 32'(2 + gap);
          res.switch_value.coh_ms = 4'(coh[cev.ev.profile]);
          res.switch_value.sync = 1'b1;
        end
        return;
      end

      // Sync check
      if (holds) begin
        if (chan[c].hist[chan[c].phase] == chan[c].hist[best]) begin
          clear_histogram(c);
        end else begin
          return_to_bit_sync(cev, 0, res);
          return;
        end
      end
      if (symbol_steps(cev, pi, k, r, res)) return_to_bit_sync(cev, 1, res);
    endfunction

    function void clear_histogram(int c);
      foreach (chan[c].hist[b]) chan[c].hist[b] = 0;
      chan[c].compared = 0;
    endfunction

    function void return_to_bit_sync(chain_event_t cev, bit cause, inout result_t res);
      int c = int'(cev.ev.ch);
      channel_t kept = chan[c];
      clear(c);
      chan[c].prev_valid = kept.prev_valid;
      chan[c].prev_i = kept.prev_i;
      chan[c].prev_q = kept.prev_q;
      chan[c].wraps = kept.wraps;
      chan[c].epoch_high = kept.epoch_high;
      chan[c].strings = kept.strings;
      chan[c].returns = (kept.returns < 15) ? kept.returns + 1 : 15;
      chan[c].return_cause = cause;
      res.switch_valid = 1;
      res.switch_value.ch = cev.ev.ch;
      res.switch_value.gen = cev.ev.gen;
      res.switch_value.epoch = cev.ev.epoch + 32'd2;
      res.switch_value.coh_ms = 4'd1;
      res.switch_value.sync = 1'b0;
    endfunction

    // Steps 1 to 5 of symbol sync: whether the decision holds, and its best bin
    function void histogram_steps(chain_event_t cev, int pi, int pq, int r, output bit holds,
                                  output int best);
      int c = int'(cev.ev.ch);
      longint m = (pi < 0 ? -longint'(pi) : pi);
      longint mq = (pq < 0 ? -longint'(pq) : pq);
      int sh;
      int ui;
      int uq;
      int second;
      holds = 0;
      best  = 0;
      if (mq > m) m = mq;
      sh = bitlen(m) - 15;
      if (sh < 0) sh = 0;
      ui = pi >>> sh;
      uq = pq >>> sh;
      if (cev.loop.coasted) begin
        chan[c].prev_valid = 0;
        return;
      end
      if (!chan[c].prev_valid) begin
        chan[c].prev_valid = 1;
        chan[c].prev_i = ui;
        chan[c].prev_q = uq;
        return;
      end
      begin
        longint d = longint'(ui) * chan[c].prev_i + longint'(uq) * chan[c].prev_q;
        if (d < 0) chan[c].hist[r] = sat16(chan[c].hist[r] + 1);
        chan[c].compared = sat16(chan[c].compared + 1);
      end
      chan[c].prev_i = ui;
      chan[c].prev_q = uq;
      for (int b = 1; b < PHASES; b++) if (chan[c].hist[b] > chan[c].hist[best]) best = b;
      second = 0;
      for (int b = 0; b < PHASES; b++)
      if (b != best && chan[c].hist[b] > second) second = chan[c].hist[b];
      holds = chan[c].compared >= sync_min && chan[c].hist[best] - second >= sync_margin &&
          16 * chan[c].hist[best] >= sync_ratio * second;
    endfunction

    // Returns 1 when the string limit sends the channel back to bit sync
    function bit symbol_steps(chain_event_t cev, int pi, bit [31:0] k, int r, inout result_t res);
      int c = int'(cev.ev.ch);
      int pos = ((r - chan[c].phase) % 10 + 10) % 10;
      longint add = cev.loop.coasted ? 0 : pi;
      bit s;
      int e;
      bit found;
      bit fpol;
      bit at_x;
      bit pairing_decided;
      int q;
      logic [31:0] entry;
      if (pos == 0) begin
        chan[c].sum = add;
        chan[c].open = 1;
        chan[c].phase_lock = cev.loop.phase_lock;
        return 0;
      end
      if (!chan[c].open) return 0;
      chan[c].sum = 32'(chan[c].sum + add);
      chan[c].sum = longint'($signed(32'(chan[c].sum)));
      chan[c].phase_lock &= cev.loop.phase_lock;
      if (pos != 9) return 0;
      chan[c].open = 0;
      s = chan[c].sum < 0;

      // Violations and window
      if (chan[c].fill != 0 && s == chan[c].last_symbol) begin
        chan[c].viol[chan[c].index%2] = sat16(chan[c].viol[chan[c].index%2] + 1);
      end
      chan[c].shift = {chan[c].shift[MARK-2:0], s};
      if (chan[c].fill < MARK) chan[c].fill++;

      // Mark
      e = popcount(chan[c].shift ^ pattern);
      found = 0;
      fpol = 0;
      if (chan[c].fill == MARK) begin
        if (e <= tolerance) found = 1;
        else if (MARK - e <= tolerance) begin
          found = 1;
          fpol  = 1;
        end
      end
      at_x = (k == chan[c].expect_epoch);
      if (chan[c].lock) begin
        if (at_x) begin
          if (found && fpol == chan[c].polarity) begin
            res.accepted = 1;
            chan[c].expect_epoch = k + 2000;
            chan[c].miss = 0;
          end else if (chan[c].miss + 1 >= (miss_limit == 0 ? 1 : miss_limit)) begin
            chan[c].lock = 0;
            chan[c].candidate = 0;
            chan[c].miss = 0;
          end else begin
            chan[c].expect_epoch = k + 2000;
            chan[c].miss++;
          end
        end
      end else if (found) begin
        res.accepted = 1;
        if (chan[c].candidate && at_x && fpol == chan[c].polarity) begin
          chan[c].lock = 1;
        end else begin
          chan[c].polarity = fpol;
        end
        chan[c].candidate = 1;
        chan[c].expect_epoch = k + 2000;
        chan[c].miss = 0;
      end else if (chan[c].candidate && at_x) begin
        chan[c].candidate = 0;
      end
      if (res.accepted) chan[c].strings++;

      // Entry
      pairing_decided = chan[c].viol[0] != chan[c].viol[1];
      q = (chan[c].viol[1] < chan[c].viol[0]) ? 1 : 0;
      entry = '0;
      entry[31] = 1'b1;
      entry[28] = chan[c].phase_lock;
      entry[27] = chan[c].lock;
      entry[24] = s ^ chan[c].polarity;
      entry[21:16] = 6'(c);
      entry[15:0] = 16'(chan[c].index);
      if (pairing_decided && (chan[c].index % 2) == q) begin
        entry[25] = 1'b1;
        entry[26] = chan[c].last_symbol ^ chan[c].polarity;
      end
      res.entry_valid = 1;
      res.entry = entry;
      chan[c].last_symbol = s;
      chan[c].index = (chan[c].index + 1) % 65536;

      if (fifo_level >= FIFO_DEPTH) begin
        res.entry_valid = 0;
        overflows++;
      end else if (allow_overflow) begin
        fifo_level++;
      end

      // String limit
      if (chan[c].lock) chan[c].unlocked = 0;
      else if (chan[c].unlocked < STRING_LIMIT) chan[c].unlocked++;
      return chan[c].unlocked == STRING_LIMIT && !res.accepted;
    endfunction

  endclass

endpackage
