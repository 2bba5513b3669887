// Loop processor arithmetic: CORDIC, discriminators, filters, lock detectors and C/N0

class jsh_loop_profile;
  bit [31:0] gains[9];
endclass

// Registers of the loop window that the arithmetic reads
class jsh_loop_regs;
  jsh_loop_profile profiles[NUM_PROFILES];
  bit [31:0] cn0_lost = 32'h1E00_1A00;
  bit [31:0] lost_ms = 500;
  bit [31:0] plock = 32'h1B00_1B00;
  bit [31:0] flock = 32'h1000_0800;

  function new();
    foreach (profiles[p]) begin
      profiles[p] = new();
      foreach (profiles[p].gains[k]) profiles[p].gains[k] = 0;
    end
  endfunction
endclass

typedef enum int {
  GAIN_PLL_PROP = 0,
  GAIN_PLL_FREQ = 1,
  GAIN_PLL_RATE = 2,
  GAIN_PULL_FREQ = 3,
  GAIN_PULL_RATE = 4,
  GAIN_ASSIST_FREQ = 5,
  GAIN_ASSIST_RATE = 6,
  GAIN_DLL_PROP = 7,
  GAIN_DLL_FREQ = 8
} jsh_gain_e;

class jsh_loop_math;
  static
  int
  angle_table[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };
  static int offset_table[10] = '{7680, 6909, 6459, 6139, 5891, 5688, 5517, 5368, 5237, 5120};

  static function longint wrap(longint value, int bits);
    longint shifted;
    shifted = value <<< (64 - bits);
    return shifted >>> (64 - bits);
  endfunction

  // Circular vectoring: angle in 2^-16 cycle and magnitude with the CORDIC gain
  static function void vector(longint x_in, longint y_in, output int theta,
                              output longint magnitude);
    longint x;
    longint y;
    longint x_next;
    longint z;
    x = 4 * wrap(x_in, 32);
    y = 4 * wrap(y_in, 32);
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 19;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = wrap(z + angle_table[i], 20);
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = wrap(z - angle_table[i], 20);
      end
      x = x_next;
    end
    theta = int'(wrap((z + 8) >>> 4, 16));
    magnitude = x >>> 2;
  endfunction

  // Linear vectoring: y / x in 2^-16
  static function int ratio(longint x, longint y);
    longint z;
    if (x == 0) return 0;
    z = 0;
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        y = y - (x >>> i);
        z = z + (longint'(1) << (16 - i));
      end else begin
        y = y + (x >>> i);
        z = z - (longint'(1) << (16 - i));
      end
    end
    return int'(z);
  endfunction

  static function int fold(int theta);
    if (theta >= -(1 << 14) && theta < (1 << 14)) return theta;
    return int'(wrap(theta + (1 << 15), 16));
  endfunction

  static function longint term(longint error, bit [31:0] gain);
    longint product;
    product = error * longint'(gain[15:0]) * 256;
    return wrap(product >>> gain[20:16], 48);
  endfunction

  static function int bitlen(longint unsigned x);
    int length;
    length = 0;
    while (x != 0) begin
      length++;
      x = x >> 1;
    end
    return length;
  endfunction

  static function int log2q(longint unsigned x);
    int k;
    int f;
    k = bitlen(x) - 1;
    f = int'(((x << 6) >> k) & 63);
    return 256 * k + int'($floor(
        256.0 * $log10(1.0 + (real'(f) + 0.5) / 64.0) / $log10(2.0) + 0.5
    ));
  endfunction
endclass

// Loop state of one channel run
class jsh_loop_channel;
  localparam int CN0_PERIOD_MS = 50;

  jsh_loop_regs regs;
  int mode;
  int profile;

  int state;
  bit phase_lock;
  bit freq_lock;
  bit code_lock;
  int coh_len;
  longint sum_e_i, sum_e_q, sum_p_i, sum_p_q, sum_l_i, sum_l_q, sum_n_i, sum_n_q;
  int count;
  bit window_coasted;
  // The last dump was coasted for blanking, which its latches carry
  bit last_blanked = 0;
  bit prev_valid;
  // Symbol sync comes from the meander unit's switch
  bit symbol_sync;
  int theta_prev;
  longint f_acc;
  longint r_acc;
  longint ci_acc;
  longint doppler;
  longint code_corr;
  longint pm;
  longint loss;
  longint fm;
  longint spread_short;
  longint spread_long;
  int cn0;
  bit cn0_valid;
  int period_shift;
  int period_nw;
  longint unsigned period_ps;
  longint unsigned period_ns;
  int period_ms;
  bit period_open;
  int lost_count;

  // The symbol-sync switch in waiting and the epoch of the dump in hand
  bit switch_pending = 0;
  bit [31:0] switch_epoch;
  int switch_coh;
  bit switch_sync;
  bit [31:0] dump_epoch = 0;
  int switches_applied = 0;

  function new(jsh_loop_regs regs, int mode, int profile, bit [31:0] doppler0,
               bit [31:0] code_corr0);
    this.regs = regs;
    this.mode = mode;
    this.profile = profile;
    state = (mode == MODE_CAL) ? TRK_CAL : TRK_PULL_IN;
    {phase_lock, freq_lock, code_lock} = '0;
    coh_len = 1;
    symbol_sync = 0;
    clear_sums();
    prev_valid = 0;
    theta_prev = 0;
    doppler = longint'($signed(doppler0));
    code_corr = longint'($signed(code_corr0));
    f_acc = doppler <<< 16;
    r_acc = 0;
    ci_acc = code_corr <<< 16;
    pm = 1 << 17;
    loss = 0;
    fm = (1 << 19) - 1;
    spread_short = 1 << 17;
    spread_long = 1 << 17;
    cn0 = 0;
    cn0_valid = 0;
    period_open = 0;
    lost_count = 0;
  endfunction

  // NORM[n] = round(2^15 / n)
  static function int norm(int n);
    return (2 * (1 << 15) + n) / (2 * n);
  endfunction

  function void take_switch(sym_switch_t switch_in);
    switch_pending = 1;
    switch_epoch = switch_in.epoch;
    switch_coh = (switch_in.coh_ms == 0 || switch_in.coh_ms > 10) ? 1 : int'(switch_in.coh_ms);
    switch_sync = switch_in.sync;
  endfunction

  // The window at the switch epoch has closed; the next dump starts the new length
  function void apply_switch();
    coh_len = switch_coh;
    symbol_sync = switch_sync;
  endfunction

  function void clear_sums();
    {sum_e_i, sum_e_q, sum_p_i, sum_p_q, sum_l_i, sum_l_q, sum_n_i, sum_n_q} = '0;
    count = 0;
    window_coasted = 0;
  endfunction

  // Coasting for blanking from the dump event's half-epoch counts
  static function bit blank_coasts(blank_counts_t counts);
    longint samples;
    longint flagged;
    samples = longint'(counts.first_samples) + longint'(counts.second_samples);
    flagged = longint'(counts.first_blanked) + longint'(counts.second_blanked);
    if (2 * flagged > samples) return 1;
    if (counts.first_samples > 0 && counts.first_blanked == counts.first_samples) return 1;
    return counts.second_samples > 0 && counts.second_blanked == counts.second_samples;
  endfunction

  function bit [31:0] gain(jsh_gain_e which);
    return regs.profiles[profile].gains[which];
  endfunction

  // One dump with its accumulators; returns 1 when the update carries the stop flag
  function bit dump(longint e_i, longint e_q, longint p_i, longint p_q, longint l_i, longint l_q,
                    longint n_i, longint n_q, longint h_i, longint h_q, bit coasted = 0,
                    bit blanked = 0);
    int theta_p;
    int theta_h;
    int theta_s;
    int theta_unused;
    longint m_p;
    longint m_e;
    longint m_l;
    longint m_n;
    longint m_unused;
    int phi;
    int ef;
    int em;
    int eh;
    int ew;
    int dtheta;
    int spread;
    bit spread_valid;
    int r;
    int nw;
    longint r_next;
    longint f_next;
    bit [31:0] fll_freq;
    bit [31:0] fll_rate;
    longint abs_phi;
    longint fm_level;
    bit switch_here;
    int state_before;
    int kept_len;

    if (mode == MODE_CAL) return 0;
    last_blanked = blanked;
    if (blanked) coasted = 1;
    state_before = state;
    if (switch_pending && 32'(switch_epoch - dump_epoch) >= 32'h8000_0000) switch_pending = 0;
    switch_here = switch_pending && dump_epoch == switch_epoch;

    // A closed-loop channel takes a sync switch only in PLL with a clear loss count, otherwise
    // the switch waits a symbol
    if (switch_here && switch_sync && mode == MODE_CLOSED && (state != TRK_PLL || loss != 0)) begin
      switch_epoch = switch_epoch + 10;
      switch_here = 0;
    end
    sum_e_i += e_i;
    sum_e_q += e_q;
    sum_p_i += p_i;
    sum_p_q += p_q;
    sum_l_i += l_i;
    sum_l_q += l_q;
    sum_n_i += n_i;
    sum_n_q += n_q;
    count++;
    if (coasted) window_coasted = 1;
    if (count < coh_len && !switch_here) return state == TRK_LOST;
    nw = count;
    if (switch_here) begin
      switch_pending = 0;
      switches_applied++;
    end

    // A coasted window only drops its sums and the previous angle
    if (window_coasted) begin
      clear_sums();
      prev_valid = 0;
      if (switch_here) apply_switch();
      return state == TRK_LOST;
    end

    // Discriminators
    jsh_loop_math::vector(sum_p_i, sum_p_q, theta_p, m_p);
    jsh_loop_math::vector(sum_e_i, sum_e_q, theta_unused, m_e);
    jsh_loop_math::vector(sum_l_i, sum_l_q, theta_unused, m_l);
    jsh_loop_math::vector(sum_n_i, sum_n_q, theta_unused, m_n);
    phi = jsh_loop_math::fold(theta_p);
    dtheta = 0;
    if (h_i == 0 && h_q == 0) begin
      eh = 0;
    end else begin
      jsh_loop_math::vector(h_i, h_q, theta_h, m_unused);
      jsh_loop_math::vector(p_i - h_i, p_q - h_q, theta_s, m_unused);
      eh = int'(jsh_loop_math::wrap(theta_s - theta_h, 16));
    end
    if (prev_valid) begin
      dtheta = jsh_loop_math::fold(int'(jsh_loop_math::wrap(theta_p - theta_prev, 16)));
      ew = int'((longint'(dtheta) * longint'(norm(nw))) >>> 16);
    end else begin
      ew = 0;
    end

    // Filter and metric inputs by symbol sync and the frequency lock before this window. The
    // spread metrics take the magnitude of the angle that the frequency metric reads.
    if (symbol_sync) begin
      spread = 2 * (dtheta < 0 ? -dtheta : dtheta);
      spread_valid = prev_valid;
    end else begin
      spread = eh < 0 ? -eh : eh;
      spread_valid = !(h_i == 0 && h_q == 0);
    end
    if (symbol_sync) begin
      ef = ew;
      em = ew;
    end else if (freq_lock) begin
      ef = ew;
      em = eh;
    end else begin
      ef = eh;
      em = eh;
    end
    theta_prev = theta_p;
    prev_valid = 1;
    r = jsh_loop_math::ratio(m_e + m_l, m_e - m_l);
    clear_sums();
    if (switch_here) apply_switch();

    // Filters, with the gains of the state before this window
    if (state == TRK_PLL) begin
      fll_freq = gain(GAIN_ASSIST_FREQ);
      fll_rate = gain(GAIN_ASSIST_RATE);
    end else begin
      fll_freq = gain(GAIN_PULL_FREQ);
      fll_rate = gain(GAIN_PULL_RATE);
    end
    if (state != TRK_LOST) begin
      r_next = jsh_loop_math::wrap(
          r_acc + jsh_loop_math::term(
              nw * phi, gain(GAIN_PLL_RATE)
          ) + jsh_loop_math::term(
              nw * ef, fll_rate
          ),
          48
      );
      f_next = jsh_loop_math::wrap(
          f_acc + nw * r_next + jsh_loop_math::term(
              nw * phi, gain(GAIN_PLL_FREQ)
          ) + jsh_loop_math::term(
              nw * ef, fll_freq
          ),
          48
      );
      r_acc = r_next;
      f_acc = f_next;
      doppler =
          jsh_loop_math::wrap((f_acc + jsh_loop_math::term(phi, gain(GAIN_PLL_PROP))) >>> 16, 32);
      ci_acc = jsh_loop_math::wrap(ci_acc + jsh_loop_math::term(nw * r, gain(GAIN_DLL_FREQ)), 48);
      code_corr =
          jsh_loop_math::wrap((ci_acc + jsh_loop_math::term(r, gain(GAIN_DLL_PROP))) >>> 16, 32);

      // Lock detectors. Phase lock is set on the average and cleared by the loss count, whose
      // frequency lock and own state are the ones from before this window.
      abs_phi = (phi < 0) ? -phi : phi;
      pm = pm + ((abs_phi * 16 - pm) >>> 6);
      if (phase_lock) begin
        loss = loss + abs_phi - longint'(regs.plock[31:16]);
        if (loss < 0) loss = 0;
        if (loss >= (1 << 17)) begin
          phase_lock = 0;
          pm = 1 << 17;
          loss = 0;
        end
      end else begin
        loss = 0;
        if ((pm >>> 4) < longint'(regs.plock[15:0]) && freq_lock) phase_lock = 1;
      end

      // The thresholds are cast to signed before the compare. An unsigned operand would make
      // the whole expression unsigned and turn the shift of a negative metric into a logical one.
      // The metric averages longer once locked.
      fm = jsh_loop_math::wrap(fm + ((em * 16 - fm) >>> (freq_lock ? 8 : 4)), 20);
      fm_level = fm >>> 4;
      if (fm_level < 0) fm_level = -fm_level;
      if (spread_valid) begin
        spread_short = spread_short + ((spread * 8 - spread_short) >>> 5);
        spread_long  = spread_long + ((spread * 8 - spread_long) >>> 8);
      end
      if (fm_level < longint'(regs.flock[15:0]) &&
          ((spread_short >>> 3) < 9728 || (spread_long >>> 3) < 14336)) begin
        freq_lock = 1;
      end else if (fm_level > longint'(regs.flock[31:16]) ||
                   ((spread_short >>> 3) > 12288 && (spread_long >>> 3) > 15360)) begin
        freq_lock = 0;
      end

      estimate_cn0(nw, m_p, m_n);

      if (state == TRK_PULL_IN && phase_lock) state = TRK_PLL;
      else if (state == TRK_PLL && !phase_lock) state = TRK_PULL_IN;

      // Leaving PLL in sync goes back to 1 ms windows, and the length kept returns with PLL
      if (mode == MODE_CLOSED && symbol_sync && state_before == TRK_PLL && state != TRK_PLL) begin
        kept_len = coh_len;
        coh_len = 1;
        symbol_sync = 0;
        if (!switch_pending) begin
          switch_pending = 1;
          switch_epoch = dump_epoch + 10;
          switch_coh = kept_len;
          switch_sync = 1;
        end
      end
    end
    return state == TRK_LOST;
  endfunction

  function void estimate_cn0(int nw, longint m_p, longint m_n);
    longint unsigned mp;
    longint unsigned mn;
    longint unsigned excess;
    int c;
    if (!period_open || nw != period_nw) begin
      period_open = 1;
      period_nw = nw;
      // The larger magnitude sets the shift, so a strong prompt cannot saturate mp
      period_shift = jsh_loop_math::bitlen(longint'((m_p > m_n) ? m_p : m_n)) - 14;
      if (period_shift < 0) period_shift = 0;
      period_ps = 0;
      period_ns = 0;
      period_ms = 0;
    end
    mp = longint'(m_p) >> period_shift;
    mn = longint'(m_n) >> period_shift;
    if (mp > 65535) mp = 65535;
    if (mn > 65535) mn = 65535;
    period_ps += mp * mp;
    period_ns += mn * mn;
    period_ms += nw;
    if (period_ms < CN0_PERIOD_MS) return;

    if (period_ps <= period_ns) begin
      c = 0;
    end else if (period_ns == 0) begin
      jsh_check::fail("C/N0 period with no noise-arm power, which the loop chapter leaves open");
      c = 0;
    end else begin
      excess = period_ps - period_ns;
      c = ((jsh_loop_math::log2q(excess) - jsh_loop_math::log2q(period_ns)) * 24660 >>> 13) +
          jsh_loop_math::offset_table[nw-1];
      if (c < 0) c = 0;
      if (c > 65535) c = 65535;
    end
    if (!cn0_valid) cn0 = c;
    else cn0 = cn0 + ((c - cn0) >>> 2);
    cn0_valid = 1;
    code_lock = (cn0 >= int'(regs.cn0_lost[31:16]));
    if (mode == MODE_CLOSED) begin
      if (cn0 < int'(regs.cn0_lost[15:0])) begin
        lost_count += period_ms;
        if (lost_count >= int'(regs.lost_ms[15:0])) state = TRK_LOST;
      end else begin
        lost_count = 0;
      end
    end
    period_open = 0;
  endfunction
endclass
