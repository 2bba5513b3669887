// CW notch cascade of one band, bit-exact

class jsh_notch_section;
  localparam longint unsigned POWER_MASK = (64'd1 << NOTCH_POWER_W) - 1;
  static int cos_table[1024];
  static int sin_table[1024];
  static bit tables_ready = 0;

  // Settings in force
  notch_mode_e mode = NOTCH_OFF;
  int k = 5;
  int m = 3;
  int l = 12;
  int t = 128;

  // State
  bit [31:0] w = 0;
  longint xp_re, xp_im, yp_re, yp_im;
  longint grad;
  longint unsigned sum_in, sum_out;
  int count;
  bit detect = 0;
  bit [31:0] pin = 0;
  bit [31:0] pout = 0;

  // Counts for coverage
  longint mode_samples[4] = '{0, 0, 0, 0};
  int rises = 0;
  int falls = 0;

  function new();
    if (!tables_ready) begin
      for (int i = 0; i < 1024; i++) begin
        cos_table[i] = jsh_notch_section::round_int(16384.0 * $cos(2.0 * 3.14159265358979323846 *
                                                                   real'(i) / 1024.0));
        sin_table[i] = jsh_notch_section::round_int(16384.0 * $sin(2.0 * 3.14159265358979323846 *
                                                                   real'(i) / 1024.0));
      end
      tables_ready = 1;
    end
    clear();
  endfunction

  static function int round_int(real x);
    return int'($floor(x + 0.5));
  endfunction

  function void clear();
    xp_re = 0;
    xp_im = 0;
    yp_re = 0;
    yp_im = 0;
    grad = 0;
    sum_in = 0;
    sum_out = 0;
    count = 0;
  endfunction

  function void load(bit [31:0] ctrl, bit [31:0] freq);
    notch_ctrl_t c;
    c = notch_ctrl_t'(ctrl);
    mode = c.mode;
    k = (c.pole_shift < NOTCH_K_MIN) ? NOTCH_K_MIN : int'(c.pole_shift);
    m = int'(c.step_shift);
    l = (c.window_log2 < NOTCH_L_MIN) ? NOTCH_L_MIN : int'(c.window_log2);
    t = int'(c.threshold);
    if (!c.keep) w = freq;
    clear();
    detect = 0;
  endfunction

  static function void coefficient(bit [31:0] word, output longint a_re, output longint a_im);
    longint c;
    longint s;
    longint d24;
    c = cos_table[word[31:22]];
    s = sin_table[word[31:22]];
    d24 = (longint'(word[21:6]) * 25736) >> 14;
    a_re = c - ((s * d24 + (longint'(1) <<< 23)) >>> 24);
    a_im = s + ((c * d24 + (longint'(1) <<< 23)) >>> 24);
  endfunction

  static function longint saturate(longint value);
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return value;
  endfunction

  // One sample in: the output, whether the section applied and a rising detector. A flagged
  // sample is replaced by the section's own prediction of its input.
  function void process(input longint x_re, input longint x_im, output longint o_re,
                        output longint o_im, output bit applied, output bit rose,
                        input bit flagged = 0);
    longint a_re, a_im;
    longint u_re, u_im;
    longint p_re, p_im;
    longint y_re, y_im;
    longint g;
    bit [NOTCH_GRAD_W-1:0] g_bits;
    bit [63:0] step;
    bit next_detect;

    rose = 0;
    mode_samples[mode]++;
    if (mode == NOTCH_OFF) begin
      o_re = x_re;
      o_im = x_im;
      applied = 0;
      return;
    end

    // Filter
    coefficient(w, a_re, a_im);
    if (flagged) begin
      x_re = (a_re * xp_re - a_im * xp_im + 8192) >>> 14;
      x_im = (a_re * xp_im + a_im * xp_re + 8192) >>> 14;
    end
    u_re = yp_re - (yp_re >>> k) - xp_re;
    u_im = yp_im - (yp_im >>> k) - xp_im;
    p_re = (a_re * u_re - a_im * u_im + 8192) >>> 14;
    p_im = (a_re * u_im + a_im * u_re + 8192) >>> 14;
    y_re = saturate(x_re + p_re);
    y_im = saturate(x_im + p_im);
    g_bits = NOTCH_GRAD_W'(y_re * p_im - y_im * p_re);
    g = longint'($signed(g_bits));

    // Adaptation with the gradient of the sample before
    applied = (mode != NOTCH_AUTOMATIC) || detect;
    if (mode == NOTCH_ADAPTIVE || mode == NOTCH_AUTOMATIC) begin
      step = 64'(grad >>> m);
      w = w + step[31:0];
    end
    grad = flagged ? 0 : g;
    xp_re = x_re;
    xp_im = x_im;
    yp_re = y_re;
    yp_im = y_im;

    o_re = applied ? y_re : x_re;
    o_im = applied ? y_im : x_im;
    if (flagged) return;

    // Detection window
    sum_in = (sum_in + 64'((x_re * x_re + x_im * x_im) >> 8)) & POWER_MASK;
    sum_out = (sum_out + 64'((y_re * y_re + y_im * y_im) >> 8)) & POWER_MASK;
    count++;
    if (count == (1 << l)) begin
      next_detect = (256 * sum_out) < (longint'(t) * sum_in);
      rose = next_detect && !detect;
      if (rose) rises++;
      if (detect && !next_detect) falls++;
      detect = next_detect;
      pin = 32'(sum_in >> l);
      pout = 32'(sum_out >> l);
      sum_in = 0;
      sum_out = 0;
      count = 0;
    end
  endfunction
endclass

class jsh_notch_settings;
  longint unsigned at;
  bit [NOTCH_GAIN_W-1:0] gain;
  bit [31:0] ctrl[NOTCH_SECTIONS];
  bit [31:0] freq[NOTCH_SECTIONS];
endclass

class jsh_notch_cascade;
  jsh_notch_section sections[NOTCH_SECTIONS];

  // Staging registers and the pending commit
  bit [31:0] staged_ctrl[NOTCH_SECTIONS];
  bit [31:0] staged_freq[NOTCH_SECTIONS];
  bit [NOTCH_GAIN_W-1:0] staged_gain = NOTCH_GAIN_RESET;
  bit [SAMPLE_IDX_W-1:0] at = 0;
  bit pending = 0;
  longint unsigned pending_at;
  bit [31:0] pending_ctrl[NOTCH_SECTIONS];
  bit [31:0] pending_freq[NOTCH_SECTIONS];
  bit [NOTCH_GAIN_W-1:0] pending_gain;
  jsh_notch_settings queued[$];

  // In force
  bit [NOTCH_GAIN_W-1:0] gain = NOTCH_GAIN_RESET;
  bit [31:0] saturated = 0;
  bit notched = 0;
  bit bypassed = 0;
  int rises = 0;
  longint unsigned processed = 0;
  longint bypassed_samples = 0;
  longint notched_samples = 0;
  int commits_taken = 0;
  int commits_with_break = 0;
  int commits_in_bypass = 0;
  longint flagged_samples = 0;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (sections[s]) begin
      sections[s] = new();
      staged_ctrl[s] = 32'(NOTCH_CTRL_RESET);
      staged_freq[s] = 0;
    end
    staged_gain = NOTCH_GAIN_RESET;
    gain = NOTCH_GAIN_RESET;
    at = 0;
    pending = 0;
    queued.delete();
    saturated = 0;
    notched = 0;
    bypassed = 0;
  endfunction

  // Staging register writes, as they read back
  function void write_ctrl(int s, bit [31:0] value);
    notch_ctrl_t c;
    c = notch_ctrl_t'(value & 32'hFF_F1_1F_F3);
    if (c.pole_shift < NOTCH_K_MIN) c.pole_shift = 4'(NOTCH_K_MIN);
    if (c.window_log2 < NOTCH_L_MIN) c.window_log2 = 4'(NOTCH_L_MIN);
    staged_ctrl[s] = 32'(c);
  endfunction

  function void write_freq(int s, bit [31:0] value);
    staged_freq[s] = value;
  endfunction

  function void write_gain(bit [31:0] value);
    staged_gain = value[NOTCH_GAIN_W-1:0];
  endfunction

  function void write_at_lo(bit [31:0] value);
    at[31:0] = value;
  endfunction

  function void write_at_hi(bit [31:0] value);
    at[SAMPLE_IDX_W-1:32] = value[SAMPLE_IDX_W-33:0];
  endfunction

  // A commit judged against the band's index: 0 accepted, 1 late, 2 busy
  function int commit(longint unsigned index_now);
    if (pending || queued.size() > 0) return 2;
    if (longint'(at) < index_now) return 1;
    accept();
    return 0;
  endfunction

  // An accepted commit, queued with a copy of the staged settings until the samples reach it
  function void accept();
    jsh_notch_settings settings = new();
    settings.at = longint'(at);
    settings.gain = staged_gain;
    settings.ctrl = staged_ctrl;
    settings.freq = staged_freq;
    queued.push_back(settings);
    if (!pending) install();
  endfunction

  function void install();
    jsh_notch_settings settings;
    settings = queued.pop_front();
    pending = 1;
    pending_at = settings.at;
    pending_gain = settings.gain;
    pending_ctrl = settings.ctrl;
    pending_freq = settings.freq;
  endfunction

  function bit [31:0] status();
    bit [31:0] value;
    value = 0;
    value[0] = pending;
    value[1] = notched;
    value[2] = bypassed;
    foreach (sections[s]) value[4+s] = sections[s].detect;
    return value;
  endfunction

  static function int clamp_code(longint value);
    if (value > 7) return 7;
    if (value < -8) return -8;
    return int'(value);
  endfunction

  // One formatted sample (canonical codes) in index order
  function void process(input longint unsigned index, input int c_re, input int c_im,
                        input bit first_after_break, input bit in_cal, output int out_re,
                        output int out_im, output bit out_notched, output bit irq,
                        input bit flagged = 0);
    longint x_re, x_im;
    longint raw_re, raw_im;
    bit applied;
    bit rose;

    irq = 0;
    if (pending && index >= pending_at) begin
      foreach (sections[s]) sections[s].load(pending_ctrl[s], pending_freq[s]);
      gain = pending_gain;
      pending = 0;
      commits_taken++;
      commits_with_break += first_after_break;
      commits_in_bypass += in_cal;
      if (queued.size() > 0) install();
    end
    if (first_after_break) foreach (sections[s]) sections[s].clear();
    processed++;
    bypassed = in_cal;
    notched = 0;
    out_re = c_re;
    out_im = c_im;
    out_notched = 0;
    if (in_cal) begin
      bypassed_samples++;
      return;
    end

    x_re = longint'(2 * c_re + 1) * 256;
    x_im = longint'(2 * c_im + 1) * 256;
    if (flagged) flagged_samples++;
    foreach (sections[s]) begin
      sections[s].process(x_re, x_im, x_re, x_im, applied, rose, flagged);
      notched |= applied;
      if (rose) begin
        irq = 1;
        rises++;
      end
    end
    out_notched = notched;
    if (flagged) begin
      out_re = 0;
      out_im = 0;
    end
    if (!notched) return;
    notched_samples++;
    if (flagged) return;

    raw_re = (x_re * longint'(gain)) >>> 17;
    raw_im = (x_im * longint'(gain)) >>> 17;
    out_re = clamp_code(raw_re);
    out_im = clamp_code(raw_im);
    if ((longint'(out_re) != raw_re || longint'(out_im) != raw_im) && saturated != '1) saturated++;
  endfunction
endclass
