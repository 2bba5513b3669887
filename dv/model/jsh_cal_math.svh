// Calibration arithmetic: test signal, start phases, window signs and the solve

class jsh_cal_regs;
  static bit [15:0] cmd = WIN_CAL + REG_CAL_CMD;

  // Per-slot curves, one block of 0x80 per band
  localparam bit [15:0] CURVE_C1 = 16'h0100;
  localparam bit [15:0] CURVE_C3 = 16'h0140;
  localparam bit [15:0] CURVE_STRIDE = 16'h0080;
  // Offsets of the per-band curves that the per-slot ones replaced
  localparam bit [15:0] REMOVED_C1 = 16'h0044;
  localparam bit [15:0] REMOVED_C3 = 16'h0048;

  static function bit [15:0] band_reg(int band, bit [15:0] offset);
    return WIN_CAL + 16'(band) * CAL_BAND_STRIDE + offset;
  endfunction

  static function bit [15:0] channels(int band);
    return band_reg(band, REG_CAL_CHANNELS);
  endfunction
  static function bit [15:0] curve_c1(int band, int slot);
    return WIN_CAL + CURVE_C1 + 16'(band) * CURVE_STRIDE + 16'(4 * slot);
  endfunction
  static function bit [15:0] curve_c3(int band, int slot);
    return WIN_CAL + CURVE_C3 + 16'(band) * CURVE_STRIDE + 16'(4 * slot);
  endfunction
  static function bit [15:0] removed_c1(int band);
    return band_reg(band, REMOVED_C1);
  endfunction
  static function bit [15:0] removed_c3(int band);
    return band_reg(band, REMOVED_C3);
  endfunction
  static function bit [15:0] latency(int band);
    return band_reg(band, REG_CAL_LATENCY);
  endfunction
  static function bit [15:0] timeout(int band);
    return band_reg(band, REG_CAL_TIMEOUT);
  endfunction
  static function bit [15:0] status(int band);
    return band_reg(band, REG_CAL_STATUS);
  endfunction
  static function bit [15:0] s0_lo(int band);
    return band_reg(band, REG_CAL_S0_LO);
  endfunction
  static function bit [15:0] s1_lo(int band);
    return band_reg(band, REG_CAL_S1_LO);
  endfunction
  static function bit [15:0] commit_tic(int band);
    return band_reg(band, REG_CAL_COMMIT_TIC);
  endfunction
  static function bit [15:0] batch_block_lo(int band);
    return band_reg(band, REG_CAL_BATCH_BLOCK_LO);
  endfunction
  static function bit [15:0] end_lo(int band);
    return band_reg(band, REG_CAL_END_LO);
  endfunction
endclass

// Outcomes of CAL_STATUS
typedef enum int {
  CAL_OUTCOME_NONE = 0,
  CAL_OUTCOME_DONE = 1,
  CAL_ABORT_HOST = 2,
  CAL_ABORT_CHANNEL = 3,
  CAL_ABORT_ADC_RESET = 4,
  CAL_ABORT_INPUT_LOST = 5,
  CAL_ABORT_TIMEOUT = 6,
  CAL_ABORT_START = 7,
  CAL_ABORT_MARKER = 8
} jsh_cal_outcome_e;

// Generator state of one ADC sample
class jsh_cal_start;
  longint unsigned block;
  int chip;
  bit [31:0] code_frac;
  int slot_chip[NUM_SLOTS];
  bit [31:0] slot_frac[NUM_SLOTS];
  int epoch0;
  bit [31:0] carr_frac[NUM_SLOTS];
  bit too_far;
endclass

class jsh_cal_math;
  localparam int AMPLITUDE = 36;
  localparam int ROWS[NUM_SLOTS] = '{1, 2, 4, 8, 3, 6, 12, 11, 5, 10, 7, 14, 15, 13};

  static bit [31:0] newman[NUM_SLOTS];
  static int cos_table[256];
  static int sin_table[256];
  static bit ready = 0;

  static function void init();
    real angle;
    if (ready) return;
    for (int i = 0; i < NUM_SLOTS; i++)
      newman[i] = 32'(longint'($floor(4294967296.0 * real'((i * i) % 28) / 28.0 + 0.5)));
    for (int j = 0; j < 256; j++) begin
      angle = 2.0 * 3.14159265358979323846 * (real'(j) + 0.5) / 256.0;
      cos_table[j] = jsh_math::round_away(real'(AMPLITUDE) * $cos(angle));
      sin_table[j] = jsh_math::round_away(real'(AMPLITUDE) * $sin(angle));
    end
    jsh_math::init();
    ready = 1;
  endfunction

  // Code phase of a slot index ahead of the common code, 2^-32 chip
  static function longint unsigned offset(int slot_index);
    return ((longint'(slot_index) << 32) + NUM_SLOTS / 2) / NUM_SLOTS;
  endfunction

  static function int popcount_parity(int value);
    int parity = 0;
    for (int k = 0; k < 8; k++) parity ^= (value >> k) & 1;
    return parity;
  endfunction

  // s(i, e) of the test signal
  static function int sign(int slot_index, bit first_odd, longint unsigned epoch);
    int column;
    int odd;
    column = int'((epoch + 15) % 16);
    odd = popcount_parity(ROWS[slot_index] & column);
    if ((first_odd ^ slot_index[0]) && epoch[0]) odd ^= 1;
    return odd ? -1 : 1;
  endfunction

  // Contribution of one slot to generator sample k
  static function void slot_sample(int slot_index, bit [31:0] carr_word, bit [31:0] chip_rate,
                                   bit first_odd, bit spread, longint unsigned k,
                                   output int value_i, output int value_q);
    longint unsigned position;
    longint unsigned chips;
    int chip;
    int factor;
    bit [31:0] phase;
    init();
    position = k * longint'(chip_rate) + (spread ? offset(slot_index) : 0);
    chips = position >> 32;
    chip = int'(chips % CODE_LEN);
    factor = sign(slot_index, first_odd, chips / CODE_LEN) * jsh_math::ranging_chip(chip);
    phase = newman[slot_index] + 32'(k * longint'(carr_word));
    value_i = factor * cos_table[phase[31:24]];
    value_q = factor * sin_table[phase[31:24]];
  endfunction

  // Channel start that carries generator sample 256 B - S0 - latency
  static function jsh_cal_start start_at(longint unsigned block, longint unsigned s0, int latency,
                                         bit [31:0] chip_rate, bit [31:0] carr_words[NUM_SLOTS],
                                         bit spread);
    jsh_cal_start start = new();
    longint unsigned k;
    longint unsigned product;
    longint unsigned chips;
    longint unsigned position;
    init();

    // With the code phases spread, a start in the last chip of an epoch moves to
    // the next block, so that no slot's offset carries it into the next epoch
    for (int attempt = 0; attempt < 2; attempt++) begin
      start.block = block;
      k = block * BLOCK_SAMPLES - s0 - longint'(latency);
      start.too_far = (k >= (longint'(1) << 24));
      product = k * longint'(chip_rate);
      chips = product >> 32;
      start.chip = int'(chips % CODE_LEN);
      if (!spread || start.chip != CODE_LEN - 1 || start.too_far) break;
      block++;
    end
    start.code_frac = product[31:0];
    start.epoch0 = int'((chips / CODE_LEN) % 16);
    foreach (start.slot_chip[i]) begin
      position = longint'(product[31:0]) + (spread ? offset(i) : 0);
      start.slot_frac[i] = position[31:0];
      start.slot_chip[i] = start.chip + int'(position >> 32);
    end
    foreach (start.carr_frac[i]) start.carr_frac[i] = newman[i] + 32'(k * longint'(carr_words[i]));
    return start;
  endfunction

  // Code offset (2^-16 chip) from the window's early and late magnitudes
  static function int solve_tau(longint m_e, longint m_l, bit [31:0] c1, bit [31:0] c3);
    longint s;
    longint d;
    longint y;
    longint q;
    longint a;
    longint r2;
    longint r3;
    longint t;
    longint tau;
    s = m_e + m_l;
    d = 16 * (m_e - m_l);
    y = d;
    if (y > 2 * s) y = 2 * s;
    if (y < -2 * s) y = -2 * s;
    q = (s == 0) ? 0 : longint'(jsh_loop_math::ratio(s, y));
    a = ((q < 0) ? -q : q) >> 4;
    r2 = (a * a) >> 10;
    r3 = (a * r2) >> 8;
    if (q < 0) r3 = -r3;
    t = (longint'(1) << 29) + longint'($signed(c1)) * q * 1024 + longint'($signed(c3)) * r3;
    tau = t >>> 30;
    if (tau > 32767) tau = 32767;
    if (tau < -32768) tau = -32768;
    return int'(tau);
  endfunction
endclass

// Window sums of one calibration channel run and its result
class jsh_cal_window;
  int slot;
  int epoch0;
  bit opened = 0;
  bit closed = 0;
  int taken = 0;
  longint sum_e_i, sum_e_q, sum_p_i, sum_p_q, sum_l_i, sum_l_q;
  longint close_sample;
  int tau;
  int theta;
  longint m_e;
  longint m_l;

  function new(int slot, int epoch0);
    this.slot = slot;
    this.epoch0 = epoch0;
    {sum_e_i, sum_e_q, sum_p_i, sum_p_q, sum_l_i, sum_l_q} = '0;
  endfunction

  // A dump with epoch field k; returns 1 at the dump that closes the window
  function bit dump(longint unsigned k, longint unsigned sample, bit first_odd, longint e_i,
                    longint e_q, longint p_i, longint p_q, longint l_i, longint l_q,
                    bit [31:0] c1, bit [31:0] c3);
    int column;
    int odd;
    int s;
    longint unused;
    if (closed || k < 2) return 0;
    column = int'((longint'(epoch0) + k - 2) % 16);
    opened = 1;
    odd = jsh_cal_math::popcount_parity(jsh_cal_math::ROWS[slot] & column);
    if ((first_odd ^ slot[0]) && !column[0]) odd ^= 1;
    s = odd ? -1 : 1;
    sum_e_i += s * e_i;
    sum_e_q += s * e_q;
    sum_p_i += s * p_i;
    sum_p_q += s * p_q;
    sum_l_i += s * l_i;
    sum_l_q += s * l_q;
    taken++;
    if (taken != 16) return 0;

    closed = 1;
    close_sample = sample;
    jsh_loop_math::vector(sum_p_i, sum_p_q, theta, unused);
    jsh_loop_math::vector(sum_e_i, sum_e_q, odd, m_e);
    jsh_loop_math::vector(sum_l_i, sum_l_q, odd, m_l);
    tau = jsh_cal_math::solve_tau(m_e, m_l, c1, c3);
    return 1;
  endfunction
endclass
