// Acquisition front: snapshot image, mixing, polyphase resampling and half-bin rotation

class jsh_acq_front_model;
  static int mix_cos[256];
  static int mix_sin[256];
  static longint taps[256];
  static int rot_sin[513];
  static bit ready = 0;

  // Resampler registers of the search
  bit [31:0] rate = 32'h0D1B_7176;
  int shift = 14;

  // Outputs of the last resampled slot whose I or Q part the clamp changed
  int clipped = 0;

  // Blank flags of the snapshot; a flagged sample is mixed as 0
  bit flags[$];

  function new();
    init();
  endfunction

  static function int round_away(real x);
    if (x >= 0.0) return int'($floor(x + 0.5));
    return -int'($floor(-x + 0.5));
  endfunction

  static function real bessel_i0(real x);
    real total = 1.0;
    real term = 1.0;
    for (int k = 1; k < 40; k++) begin
      term = term * (x / (2.0 * k)) * (x / (2.0 * k));
      total += term;
    end
    return total;
  endfunction

  // Kaiser-windowed sinc, d in output samples
  static function real kernel(real d);
    real pi = 3.14159265358979323846;
    real x;
    real sinc;
    if (d <= -2.0 || d >= 2.0) return 0.0;
    x = pi * 1.05 * d;
    sinc = (d == 0.0) ? 1.0 : $sin(x) / x;
    return sinc * bessel_i0(3.0 * $sqrt(1.0 - d * d / 4.0)) / bessel_i0(3.0);
  endfunction

  static function void init();
    real pi = 3.14159265358979323846;
    if (ready) return;
    for (int p = 0; p < 256; p++) begin
      mix_cos[p] = round_away(127.0 * $cos(2.0 * pi * (real'(p) + 0.5) / 256.0));
      mix_sin[p] = round_away(127.0 * $sin(2.0 * pi * (real'(p) + 0.5) / 256.0));
    end
    for (int j = 0; j < 256; j++) taps[j] = round_away(511.0 * kernel((real'(j) - 127.5) / 64.0));
    for (int j = 0; j <= 512; j++) rot_sin[j] = round_away(127.0 * $sin(pi * real'(j) / 1024.0));
    ready = 1;
  endfunction

  // Snapshot image: groups of 64 samples in eight sample beats and one flag beat
  static function longint unsigned snapshot_beats(longint unsigned length);
    return 9 * ((length + 63) / 64);
  endfunction

  static function bit [63:0] snapshot_beat(byte unsigned codes[$], bit flagged[$],
                                           longint unsigned beat);
    bit [63:0] word;
    longint unsigned first;
    word = '0;
    first = 64 * (beat / 9);
    if (beat % 9 == 8) begin
      for (int j = 0; j < 64; j++)
        if (first + j < flagged.size()) word[j] = flagged[first+j];
    end else begin
      first += 8 * (beat % 9);
      for (int j = 0; j < 8; j++)
        if (first + j < codes.size()) word[8*j+:8] = codes[first+j];
    end
    return word;
  endfunction

  // Byte of sample m in the snapshot: Q code in bits 7:4, I code in bits 3:0
  static function int odd_value(bit [3:0] code);
    return 2 * int'($signed(code)) + 1;
  endfunction

  static function int clamp127(longint v);
    if (v > 127) return 127;
    if (v < -127) return -127;
    return int'(v);
  endfunction

  // Baseband samples of one slot from the snapshot bytes, 1,024 per ms of the capture
  function void resample(input byte unsigned snapshot[$], bit [31:0] slot_word, int capture_ms,
                         output int out_i[], output int out_q[]);
    longint acc_i[];
    longint acc_q[];
    longint count;
    longint time_fixed;
    longint unsigned phase;
    longint whole;
    int fraction;
    int p;
    int x_i;
    int x_q;
    int v_i;
    int v_q;
    int j;
    longint n;

    count = 1024 * capture_ms;
    acc_i = new[count];
    acc_q = new[count];
    foreach (acc_i[k]) begin
      acc_i[k] = 0;
      acc_q[k] = 0;
    end

    phase = 0;
    for (int m = 0; m < snapshot.size(); m++) begin
      v_i = odd_value(snapshot[m][3:0]);
      v_q = odd_value(snapshot[m][7:4]);
      if (m < flags.size() && flags[m]) begin
        v_i = 0;
        v_q = 0;
      end
      p = int'(phase[31:24]);
      x_i = v_i * mix_cos[p] + v_q * mix_sin[p];
      x_q = v_q * mix_cos[p] - v_i * mix_sin[p];
      phase = (phase + slot_word) & 64'hFFFF_FFFF;

      time_fixed = longint'(m) * longint'(rate);
      whole = time_fixed >>> 32;
      fraction = int'(time_fixed[31:26]);
      for (n = whole - 1; n <= whole + 2; n++) begin
        if (n < 0 || n >= count) continue;
        j = int'(64 * (whole - n + 2)) + fraction;
        acc_i[n] += taps[j] * x_i;
        acc_q[n] += taps[j] * x_q;
      end
    end

    out_i = new[count];
    out_q = new[count];
    clipped = 0;
    for (longint k = 0; k < count; k++) begin
      if (shift != 0) begin
        acc_i[k] = (acc_i[k] + (longint'(1) << (shift - 1))) >>> shift;
        acc_q[k] = (acc_q[k] + (longint'(1) << (shift - 1))) >>> shift;
      end
      out_i[k] = clamp127(acc_i[k]);
      out_q[k] = clamp127(acc_q[k]);
      if (out_i[k] != acc_i[k] || out_q[k] != acc_q[k]) clipped++;
    end
  endfunction

  // Blocks of a slot, plain and turned by -500 Hz from each block's first sample
  static function void blocks(int y_i[], int y_q[], output jsh_acq_block list[$]);
    jsh_acq_block block;
    int c;
    int s;
    list.delete();
    for (int b = 0; b < y_i.size() / 1024; b++) begin
      block = new();
      for (int k = 0; k < 1024; k++) begin
        block.i[k] = y_i[1024*b+k];
        block.q[k] = y_q[1024*b+k];
        if (k <= 512) begin
          s = rot_sin[k];
          c = rot_sin[512-k];
        end else begin
          s = rot_sin[1024-k];
          c = -rot_sin[k-512];
        end
        block.i_rot[k] = clamp127((longint'(block.i[k] * c + block.q[k] * s) + 64) >>> 7);
        block.q_rot[k] = clamp127((longint'(block.q[k] * c - block.i[k] * s) + 64) >>> 7);
      end
      list.push_back(block);
    end
  endfunction
endclass
