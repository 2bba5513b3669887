// Code generators, wipe-off table, sample formats and word formulas

class jsh_math;
  static int cos_table[64];
  static int sin_table[64];
  static bit [LFSR_W-1:0] ranging_state[CODE_LEN];
  static bit [LFSR_W-1:0] noise_state[CODE_LEN];
  static bit ready = 0;

  static function int round_away(real x);
    if (x >= 0.0) return int'($floor(x + 0.5));
    return -int'($floor(-x + 0.5));
  endfunction

  static function bit [LFSR_W-1:0] step_ranging(bit [LFSR_W-1:0] s);
    return {s[7:0], s[4] ^ s[8]};
  endfunction

  static function bit [LFSR_W-1:0] step_noise(bit [LFSR_W-1:0] s);
    return {s[7:0], s[3] ^ s[8]};
  endfunction

  static function void init();
    real angle;
    bit [LFSR_W-1:0] p;
    bit [LFSR_W-1:0] n;
    if (ready) return;

    for (int k = 0; k < 64; k++) begin
      angle = 2.0 * 3.14159265358979323846 * (real'(k) + 0.5) / 64.0;
      cos_table[k] = round_away(31.0 * $cos(angle));
      sin_table[k] = round_away(31.0 * $sin(angle));
    end

    p = '1;
    n = '1;
    for (int k = 0; k < CODE_LEN; k++) begin
      ranging_state[k] = p;
      noise_state[k] = n;
      p = step_ranging(p);
      n = step_noise(n);
    end
    ready = 1;
  endfunction

  // Chip bit 0 is +1 and bit 1 is -1
  static function int chip_sign(bit b);
    return b ? -1 : 1;
  endfunction

  static function int ranging_chip(int chip);
    init();
    return chip_sign(ranging_state[chip][6]);
  endfunction

  // Canonical odd value of one raw ADC component
  static function int decode(bit [ADC_W-1:0] raw, int width, int encoding);
    int r;
    int s;
    int m;
    int x;
    r = int'(raw) & ((1 << width) - 1);
    case (encoding)
      0: begin
        s = (r >> (width - 1)) & 1;
        m = r & ((1 << (width - 1)) - 1);
        return (1 - 2 * s) * (2 * m + 1);
      end
      1: begin
        x = (r >= (1 << (width - 1))) ? r - (1 << width) : r;
        return 2 * x + 1;
      end
      2: begin
        x = r - (1 << (width - 1));
        return 2 * x + 1;
      end
      default: return 0;
    endcase
  endfunction

  static function bit [FREQ_W-1:0] slot_word(bit [31:0] base, bit [31:0] spacing,
                                             bit [4:0] first_slot, int slot_index);
    int slot_number;
    slot_number = int'($signed(first_slot)) + slot_index;
    return base + 32'(slot_number) * spacing;
  endfunction

  static function bit [FREQ_W-1:0] carrier_word(bit [31:0] slot_carrier, bit [31:0] doppler);
    return slot_carrier + doppler;
  endfunction

  static function bit [FREQ_W-1:0] code_word(bit [31:0] chip_rate, bit [31:0] ratio,
                                             bit [31:0] doppler, bit [31:0] code_corr);
    longint product;
    longint aiding;
    product = longint'($signed(doppler)) * longint'({32'b0, ratio});
    aiding  = product >>> RATIO_SHIFT;
    return chip_rate + aiding[31:0] + code_corr;
  endfunction
endclass
