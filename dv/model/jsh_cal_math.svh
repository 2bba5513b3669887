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
  static function bit [15:0] window(int band);
    return band_reg(band, REG_CAL_WINDOW);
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

// Generator words of a run: carrier words with their offsets, batches and length
class jsh_cal_config;
  bit [31:0] chip_rate;
  bit [31:0] carr_words[NUM_SLOTS];
  bit [31:0] offsets[NUM_SLOTS];
  int batch[NUM_SLOTS];
  int count;
  int epochs;
  int batches;
  longint unsigned kend;
endclass

// Start of one batch: its block and the generator state in the block's first sample
class jsh_cal_start;
  longint unsigned block;
  longint k;
  int slot_chip[NUM_SLOTS];
  bit [31:0] slot_frac[NUM_SLOTS];
  bit [31:0] carr_frac[NUM_SLOTS];
endclass

class jsh_cal_math;
  localparam int AMPLITUDE = 36;
  // Carrier offset steps by position in the batch, grids of 20 and 10 epochs
  localparam int STEP20[NUM_SLOTS] = '{11, 15, 6, 9, 17, 2, 9, 3, 15, 13, 2, 18, 4, 17};
  localparam int STEP10[10] = '{6, 4, 0, 7, 8, 8, 7, 0, 4, 6};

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

  // First sample of common epoch e, ceil(e x 511 x 2^32 / R)
  static function longint unsigned epoch_sample(longint unsigned epoch, bit [31:0] chip_rate);
    longint unsigned position = (epoch * CODE_LEN) << 32;
    return (position + longint'(chip_rate) - 1) / longint'(chip_rate);
  endfunction

  // Words of a run from the slot table, CAL_COUNT and CAL_WINDOW
  static function jsh_cal_config configure(bit [31:0] slot_words[NUM_SLOTS], bit [31:0] chip_rate,
                                           int count, int epochs);
    jsh_cal_config setup = new();
    longint unsigned grid;
    longint unsigned step;
    int position;
    grid = (epochs % 20 == 0) ? 20 : 10;
    step = (2 * longint'(chip_rate) + CODE_LEN * grid) / (2 * CODE_LEN * grid);
    setup.chip_rate = chip_rate;
    setup.count = count;
    setup.epochs = epochs;
    setup.batches = (NUM_SLOTS + count - 1) / count;
    setup.kend = epoch_sample(longint'(setup.batches * epochs), chip_rate) - 1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      setup.batch[i] = i / count;
      position = i - count * setup.batch[i];
      // The 10-epoch grid serves at most 10 positions, and a start that needs more is refused
      if (grid == 20) setup.offsets[i] = 32'(longint'(STEP20[position]) * step);
      else setup.offsets[i] = (position < 10) ? 32'(longint'(STEP10[position]) * step) : 0;
      setup.carr_words[i] = slot_words[i] + setup.offsets[i];
    end
    return setup;
  endfunction

  // Contribution of one slot to generator sample k, zero outside its batch's window
  static function void slot_sample(int slot_index, jsh_cal_config setup, longint unsigned k,
                                   output int value_i, output int value_q);
    longint unsigned position;
    longint unsigned chips;
    longint unsigned epoch;
    int factor;
    bit [31:0] phase;
    init();
    value_i = 0;
    value_q = 0;
    if (k > setup.kend) return;
    position = k * longint'(setup.chip_rate) + offset(slot_index);
    chips = position >> 32;
    epoch = chips / CODE_LEN;
    if (epoch < longint'(setup.batch[slot_index] * setup.epochs) ||
        epoch >= longint'((setup.batch[slot_index] + 1) * setup.epochs))
      return;
    factor = jsh_math::ranging_chip(int'(chips % CODE_LEN));
    phase = newman[slot_index] + 32'(k * longint'(setup.carr_words[slot_index]));
    value_i = factor * cos_table[phase[31:24]];
    value_q = factor * sin_table[phase[31:24]];
  endfunction

  // Channel start of batch j, one block before the ADC sample that carries its window's first
  // generator sample
  static function jsh_cal_start start_at(int batch, longint unsigned s0, int latency,
                                         jsh_cal_config setup);
    jsh_cal_start start = new();
    longint position;
    longint chips;
    init();
    start.block = ((s0 + longint'(latency) +
                    epoch_sample(longint'(batch * setup.epochs), setup.chip_rate)) >> BLOCK_SHIFT) - 1;
    start.k = longint'(start.block * BLOCK_SAMPLES) - longint'(s0) - longint'(latency);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      position = start.k * longint'(setup.chip_rate) + longint'(offset(i));
      chips = position >>> 32;
      start.slot_chip[i] = int'(((chips % CODE_LEN) + CODE_LEN) % CODE_LEN);
      start.slot_frac[i] = position[31:0];
      start.carr_frac[i] = newman[i] + 32'(start.k * longint'(setup.carr_words[i]));
    end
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
  int epochs;
  bit opened = 0;
  bit closed = 0;
  int taken = 0;
  longint sum_e_i, sum_e_q, sum_p_i, sum_p_q, sum_l_i, sum_l_q;
  longint close_sample;
  int tau;
  int theta;
  longint m_e;
  longint m_l;

  function new(int slot, int epochs);
    this.slot = slot;
    this.epochs = epochs;
    {sum_e_i, sum_e_q, sum_p_i, sum_p_q, sum_l_i, sum_l_q} = '0;
  endfunction

  // A dump with epoch field k; the window is k = 2 to epochs + 1, and its last dump solves.
  // The test signal has no signs, so first_odd is not used.
  function bit dump(longint unsigned k, longint unsigned sample, bit first_odd, longint e_i,
                    longint e_q, longint p_i, longint p_q, longint l_i, longint l_q,
                    bit [31:0] c1, bit [31:0] c3);
    int unused_angle;
    longint unused;
    if (closed || k < 2) return 0;
    opened = 1;
    sum_e_i += e_i;
    sum_e_q += e_q;
    sum_p_i += p_i;
    sum_p_q += p_q;
    sum_l_i += l_i;
    sum_l_q += l_q;
    taken++;
    if (taken != epochs) return 0;

    closed = 1;
    close_sample = sample;
    jsh_loop_math::vector(sum_p_i, sum_p_q, theta, unused);
    jsh_loop_math::vector(sum_e_i, sum_e_q, unused_angle, m_e);
    jsh_loop_math::vector(sum_l_i, sum_l_q, unused_angle, m_l);
    tau = jsh_cal_math::solve_tau(m_e, m_l, c1, c3);
    return 1;
  endfunction
endclass
