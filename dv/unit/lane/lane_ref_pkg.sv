// Reference model of the tracking arithmetic, sample by sample
package lane_ref_pkg;
  import jsh_pkg::*;

  localparam int TABLE_SIZE = 64;
  localparam int CHIPS = 511;
  localparam longint unsigned FRAC_ONE = 64'h1_0000_0000;

  // The band's TIC sequence, and the last TIC passed before its restart
  typedef struct {
    bit valid;
    longint unsigned base;
    longint unsigned period;
    bit earlier_valid;
    longint unsigned earlier_sample;
    longint unsigned earlier_number;
  } tic_plan_t;

  int cos_table[TABLE_SIZE];
  int sin_table[TABLE_SIZE];
  bit tables_ready;
  longint unsigned stream_seed;

  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  function automatic void build_tables();
    real angle;
    for (int k = 0; k < TABLE_SIZE; k++) begin
      angle = 2.0 * 3.14159265358979323846 * (real'(k) + 0.5) / real'(TABLE_SIZE);
      cos_table[k] = round_away(31.0 * $cos(angle));
      sin_table[k] = round_away(31.0 * $sin(angle));
    end
    tables_ready = 1;
  endfunction

  // Sample stream of a band: a fixed hash of the band and sample index
  function automatic logic [7:0] sample_code(int band, longint unsigned index);
    longint unsigned mix;
    mix = index * 64'h9E37_79B9_7F4A_7C15 + longint'(band + 1) * 64'hC2B2_AE3D_27D4_EB4F + stream_seed;
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hBF58_476D_1CE4_E5B9;
    mix = mix ^ (mix >> 32);
    return mix[7:0];
  endfunction

  // Blank flags of a band: short runs of up to 65 samples in about one
  // stretch of 64 in eight, and one flagged stretch of 16,384 samples in every
  // 65,536, long enough to cover a half-epoch at up to 32 MS/s
  function automatic bit sample_flag(int band, longint unsigned index);
    logic [7:0] run_hash;
    if (((index >> 14) & 3) == 1) return 1;
    run_hash = sample_code(band + 2, index >> 6);
    return run_hash < 8'd32 && (index & 63) <= longint'(run_hash[5:0]) + 1;
  endfunction

  function automatic logic [SAMPLES_PER_WORD-1:0] ring_flags(int band, longint unsigned block, int word);
    logic [SAMPLES_PER_WORD-1:0] value;
    for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
      value[j] = sample_flag(band, block * BLOCK_SAMPLES + longint'(word * SAMPLES_PER_WORD + j));
    end
    return value;
  endfunction

  function automatic logic [RING_WORD_W-1:0] ring_word(int band, longint unsigned block, int word);
    logic [RING_WORD_W-1:0] value;
    for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
      value[8*j+:8] = sample_code(band, block * BLOCK_SAMPLES + longint'(word * SAMPLES_PER_WORD + j));
    end
    return value;
  endfunction

  // Canonical value 2c + 1 of a 4-bit code
  function automatic int odd_value(logic [3:0] code);
    return 2 * int'($signed(code)) + 1;
  endfunction

  function automatic logic [8:0] lfsr_after(int steps, bit noise_arm);
    logic [8:0] state = 9'h1FF;
    for (int step = 0; step < steps; step++) begin
      if (noise_arm) state = {state[7:0], state[3] ^ state[8]};
      else state = {state[7:0], state[4] ^ state[8]};
    end
    return state;
  endfunction

  function automatic int wrap28(longint value);
    longint shifted;
    shifted = value <<< 36;
    return int'(shifted >>> 36);
  endfunction

  // First TIC at or after a sample, as sample and number
  function automatic bit tic_at_or_after(tic_plan_t plan, longint unsigned from_sample, output longint unsigned sample,
                                         output longint unsigned number);
    if (!plan.valid) return 0;
    if (from_sample <= plan.base) begin
      number = 0;
    end else begin
      number = (from_sample - plan.base + plan.period - 1) / plan.period;
    end
    sample = plan.base + number * plan.period;
    return 1;
  endfunction

  class chan_model;
    ch_t ch;
    gen_t gen;
    ch_cfg_t cfg;
    longint unsigned carr;
    longint unsigned code_frac;
    int chip;
    longint unsigned epoch;
    logic [8:0] lfsr_p;
    logic [8:0] lfsr_n;
    int acc[10];
    int blank[4];

    function new(ch_t ch, gen_t gen, ch_cfg_t cfg, longint unsigned carr_frac, int chip, longint unsigned code_frac);
      if (!tables_ready) build_tables();
      this.ch = ch;
      this.gen = gen;
      this.cfg = cfg;
      this.carr = carr_frac;
      this.code_frac = code_frac;
      this.chip = chip;
      this.epoch = 0;
      this.lfsr_p = lfsr_after(chip, 0);
      this.lfsr_n = lfsr_after(chip, 1);
      foreach (acc[k]) acc[k] = 0;
      foreach (blank[k]) blank[k] = 0;
    endfunction

    function event_t base_event(ev_kind_e kind, longint unsigned sample);
      event_t ev = '0;
      ev.kind = kind;
      ev.ch = ch;
      ev.gen = gen;
      ev.band = cfg.band;
      ev.slot = cfg.slot;
      ev.mode = cfg.mode;
      ev.profile = cfg.profile;
      ev.reason = STOP_NONE;
      ev.sample = sample;
      return ev;
    endfunction

    function corr_acc_t acc_struct();
      corr_acc_t value;
      value.e_i = acc[0];
      value.e_q = acc[1];
      value.p_i = acc[2];
      value.p_q = acc[3];
      value.l_i = acc[4];
      value.l_q = acc[5];
      value.n_i = acc[6];
      value.n_q = acc[7];
      value.h_i = acc[8];
      value.h_q = acc[9];
      return value;
    endfunction

    function blank_counts_t blank_struct();
      blank_counts_t value;
      value.first_samples = blank[0][BLANK_COUNT_W-1:0];
      value.first_blanked = blank[1][BLANK_COUNT_W-1:0];
      value.second_samples = blank[2][BLANK_COUNT_W-1:0];
      value.second_blanked = blank[3][BLANK_COUNT_W-1:0];
      return value;
    endfunction

    function nco_state_t nco_struct();
      nco_state_t value;
      value.carr_cycles = carr[63:32];
      value.carr_frac = carr[31:0];
      value.epoch = epoch[31:0];
      value.chip = chip[8:0];
      value.code_frac = code_frac[31:0];
      value.lfsr_p = lfsr_p;
      value.lfsr_n = lfsr_n;
      return value;
    endfunction

    // One block of 256 samples, events in emission order
    function void run_block(longint unsigned block, nco_words_t words, tic_plan_t tic, int update_delay,
                            ref event_t events[$]);
      longint unsigned first = block * BLOCK_SAMPLES;
      longint unsigned tic_sample;
      longint unsigned tic_number;
      bit tic_here;
      longint unsigned half = longint'(cfg.half_spacing) << 16;
      longint unsigned carr_step = {{32{words.carr_word[31]}}, words.carr_word};

      tic_here = tic_at_or_after(tic, first, tic_sample, tic_number) && tic_sample < first + BLOCK_SAMPLES;
      if (tic.earlier_valid && tic.earlier_sample >= first && tic.earlier_sample < first + BLOCK_SAMPLES) begin
        tic_here = 1;
        tic_sample = tic.earlier_sample;
        tic_number = tic.earlier_number;
      end

      for (int n = 0; n < BLOCK_SAMPLES; n++) begin
        longint unsigned sample = first + n;
        logic [7:0] code;
        int vi;
        int vq;
        int index;
        int wi;
        int wq;
        int chips[4];
        bit early_next;
        bit late_prev;
        bit flag;
        int half_base;

        if (tic_here && tic_sample == sample) begin
          event_t ev = base_event(EV_LATCH, sample);
          latch_payload_t latch;
          latch.carr_cycles = carr[63:32];
          latch.carr_frac = carr[31:0];
          latch.epoch = epoch[31:0];
          latch.chip = chip[8:0];
          latch.code_frac = code_frac[31:0];
          latch.words = words;
          latch.tic = tic_number[31:0];
          ev.epoch = epoch[31:0];
          ev.payload = {{LATCH_PAD_W{1'b0}}, latch};
          events.push_back(ev);
        end

        code = sample_code(cfg.band, sample);
        vi = odd_value(code[3:0]);
        vq = odd_value(code[7:4]);
        index = int'(carr[31:26]);
        wi = vi * cos_table[index] + vq * sin_table[index];
        wq = vq * cos_table[index] - vi * sin_table[index];
        flag = sample_flag(cfg.band, sample);
        if (flag) begin
          wi = 0;
          wq = 0;
        end
        half_base = (chip < 256) ? 0 : 2;
        blank[half_base]++;
        if (flag) blank[half_base+1]++;

        early_next = (code_frac + half) >= FRAC_ONE;
        late_prev = code_frac < half;
        chips[0] = early_next ? lfsr_p[5] : lfsr_p[6];
        chips[1] = lfsr_p[6];
        chips[2] = late_prev ? lfsr_p[7] : lfsr_p[6];
        chips[3] = lfsr_n[8];
        for (int arm = 0; arm < 4; arm++) begin
          int sign = chips[arm] ? -1 : 1;
          acc[2*arm] = wrap28(longint'(acc[2*arm]) + sign * wi);
          acc[2*arm+1] = wrap28(longint'(acc[2*arm+1]) + sign * wq);
        end

        carr = carr + carr_step;
        code_frac = code_frac + words.code_word;
        if (code_frac >= FRAC_ONE) begin
          code_frac = code_frac - FRAC_ONE;
          lfsr_p = {lfsr_p[7:0], lfsr_p[4] ^ lfsr_p[8]};
          lfsr_n = {lfsr_n[7:0], lfsr_n[3] ^ lfsr_n[8]};
          chip = chip + 1;
          if (chip == CHIPS) begin
            chip = 0;
            epoch = (epoch + 1) & 64'hFFFF_FFFF;
          end
          if (chip == 256) begin
            acc[8] = acc[2];
            acc[9] = acc[3];
          end
          if (chip == 0) begin
            event_t ev = base_event(EV_DUMP, sample + 1);
            ev.epoch = epoch[31:0];
            ev.apply_block = ((sample + 1) >> BLOCK_SHIFT) + 1 + update_delay;
            ev.payload = acc_struct();
            ev.blank = blank_struct();
            events.push_back(ev);
            foreach (acc[k]) acc[k] = 0;
            foreach (blank[k]) blank[k] = 0;
          end
        end
      end
    endfunction
  endclass

endpackage
