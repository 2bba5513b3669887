// Model-only checks against the polynomials, the table formula and closed forms
module jsh_model_selftest;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  // Blanker runs on noise of p = 2 (codes 0) with m0 = 2.0, so the mean stays put until a pulse
  localparam bit [31:0] MEAN_TWO = 32'h0080_0000;

  function automatic jsh_blanker_model blanker_with(int window_log2, int pre, int ratio, int post,
                                                    int max_length, int shift = 16);
    jsh_blanker_model blanker = new();
    blank_ctrl_t c;
    c = '0;
    c.enable = 1'b1;
    c.window_log2 = 3'(window_log2);
    c.pre_blank = 5'(pre);
    c.mean_shift = 5'(shift);
    c.ratio = 8'(ratio);
    blanker.write_ctrl(32'(c));
    blanker.write_post(32'(post));
    blanker.write_max_length(32'(max_length));
    blanker.write_mean(MEAN_TWO);
    blanker.accept(0);
    return blanker;
  endfunction

  // Feeds samples 0 to count - 1, code (level, 0) inside [first, last] and 0 elsewhere, with a
  // break before sample break_at, and returns the flags of the samples that left
  function automatic void blanker_feed(jsh_blanker_model blanker, int count, int first, int last,
                                       int level, int break_at, output bit flags[$],
                                       output bit [31:0] means[$]);
    jsh_blank_sample_t out;
    bit irq;
    flags.delete();
    means.delete();
    for (int n = 0; n < count; n++) begin
      int code;
      code = (n >= first && n <= last) ? level : 0;
      if (blanker.step(n, code, 0, n == break_at, 0, out, irq)) begin
        jsh_check::expect_equal(out.index, flags.size(), "blanker output order");
        flags.push_back(out.flag);
        if (out.flag && (out.code_i != 0 || out.code_q != 0))
          jsh_check::fail($sformatf("flagged sample %0d keeps its codes", out.index));
      end
      means.push_back(blanker.mean);
    end
  endfunction

  function automatic void expect_flags(bit flags[$], int first, int last, string what);
    foreach (flags[n])
      jsh_check::expect_equal(flags[n], (n >= first && n <= last), $sformatf("%s, flag of %0d", what, n));
  endfunction

  task automatic check_blanker_rules();
    jsh_blanker_model blanker;
    jsh_notch_section section;
    bit flags[$];
    bit [31:0] means[$];
    longint o_re;
    longint o_im;
    bit applied;
    bit rose;

    // Leading edge, L = 2 and P = 3, R = 10, pulse of codes (2, 0) (p = 26) on 100 to 109. The threshold is S > 80, and S = 8 + 24k after k pulse samples, so k = 3 gives
    // exactly 80 and the detector rises on 103. Samples 100 to 102 move m by 1,536, 1,535 and
    // 1,535.
    blanker = blanker_with(2, 3, 160, 2, 4096);
    blanker_feed(blanker, 200, 100, 109, 2, -1, flags, means);
    jsh_check::expect_equal(flags.size(), 168, "samples out of the line");
    expect_flags(flags, 100, 111, "leading edge");
    jsh_check::expect_equal(means[99], MEAN_TWO, "mean on noise");
    jsh_check::expect_equal(means[100], 32'd8390144, "mean after one pulse sample");
    jsh_check::expect_equal(means[102], 32'd8393214, "mean after the pulse head");
    jsh_check::expect_equal(means[109], 32'd8393214, "mean held under the detector");
    // -4,606 >>> 16 rounds to -1
    jsh_check::expect_equal(means[110], 32'd8393213, "mean after the pulse");
    jsh_check::expect_equal(means[111], 32'd8393212, "mean two after the pulse");
    jsh_check::expect_equal(blanker.pulses, 1, "pulses of the leading edge");
    jsh_check::expect_equal(blanker.flagged_count, 12, "flagged samples of the leading edge");
    jsh_check::expect_equal(blanker.flagged_below(105), 5, "flagged below 105");

    // Merging runs: a second pulse on 112 to 121 rises on 115 (m = 8,397,817 by then), and its
    // pre-blank on 112 to 114 joins the post-blank of the first, one run of 24
    blanker = blanker_with(2, 3, 160, 2, 4096);
    begin
      jsh_blank_sample_t out;
      bit irq;
      int irqs;
      flags.delete();
      irqs = 0;
      for (int n = 0; n < 200; n++) begin
        int code;
        code = ((n >= 100 && n <= 109) || (n >= 112 && n <= 121)) ? 2 : 0;
        if (blanker.step(n, code, 0, 0, 0, out, irq)) flags.push_back(out.flag);
        irqs += irq;
        if (n == 114) jsh_check::expect_equal(blanker.mean, 32'd8397817, "mean ahead of the second rise");
      end
      expect_flags(flags, 100, 123, "merged runs");
      jsh_check::expect_equal(blanker.pulses, 2, "pulses of the merged runs");
      jsh_check::expect_equal(irqs, 0, "releases of the merged runs");

      // The same with X = 20: samples 120 to 123 leave released, one interrupt
      blanker = blanker_with(2, 3, 160, 2, 20);
      flags.delete();
      for (int n = 0; n < 200; n++) begin
        int code;
        code = ((n >= 100 && n <= 109) || (n >= 112 && n <= 121)) ? 2 : 0;
        if (blanker.step(n, code, 0, 0, 0, out, irq)) flags.push_back(out.flag);
        irqs += irq;
        // Sample 120 leaves as 152 enters, and 124 clears the release as 156 enters
        if (n == 151) jsh_check::expect_equal(blanker.released, 0, "release before sample 120 leaves");
        if (n == 152) jsh_check::expect_equal(blanker.status(), 32'h9, "status at the release");
        if (n == 156) jsh_check::expect_equal(blanker.released, 0, "release after the run");
      end
      expect_flags(flags, 100, 119, "merged runs with X = 20");
      jsh_check::expect_equal(irqs, 1, "releases with X = 20");
      jsh_check::expect_equal(blanker.flagged_count, 20, "flagged samples with X = 20");
    end

    // Release after X while the pulse lasts: codes (7, 0) (p = 226) on 100 to 199, R = 2.5,
    // X = 10. The run starts at 97 with the pre-blank, sample 107 leaves released as 139 enters,
    // and the mean stays put up to 139 and moves from 140 by (226 x 2^22 - m) >>> 16.
    blanker = blanker_with(2, 3, 40, 0, 10);
    blanker_feed(blanker, 260, 100, 199, 7, -1, flags, means);
    expect_flags(flags, 97, 106, "release after X");
    jsh_check::expect_equal(means[139], MEAN_TWO, "mean up to the release");
    jsh_check::expect_equal(means[140], MEAN_TWO + 32'd14336, "mean after the release");
    jsh_check::expect_equal(blanker.releases, 1, "releases of the long run");
    jsh_check::expect_equal(blanker.pulses, 1, "pulses of the long run");

    // Break inside a run: p = 226 on 100 to 149, P = 3, Q = 5, X = 30 and a break before 120.
    // The break starts a new run, so 97 to 119 and 120 to 149 are flagged and 150 to 154 leave
    // released.
    blanker = blanker_with(2, 3, 40, 5, 30);
    blanker_feed(blanker, 260, 100, 149, 7, 120, flags, means);
    expect_flags(flags, 97, 149, "break inside a run");
    jsh_check::expect_equal(blanker.pulses, 2, "a rise on each side of the break");

    // Break in the post-blank: the pulse on 100 to 109 with Q = 20 would flag up to 129, and the
    // break before 115 ends blanking there
    blanker = blanker_with(2, 3, 40, 20, 4096);
    blanker_feed(blanker, 200, 100, 109, 7, 115, flags, means);
    expect_flags(flags, 97, 114, "break in the post-blank");

    // Staging clamps and the refusals at 1 bit
    blanker = new();
    blanker.write_ctrl(32'h0);
    jsh_check::expect_equal(blanker.staged_ctrl, 32'h0004_0020, "BLANK_CTRL clamped up");
    blanker.write_ctrl(32'hFFFF_FFFF);
    jsh_check::expect_equal(blanker.staged_ctrl, 32'hFF10_1F51, "BLANK_CTRL clamped down");
    blanker.write_max_length(0);
    jsh_check::expect_equal(blanker.staged_max_length, 1, "BLANK_MAXLEN of zero");
    blanker.write_post(32'hFFFF_FFFF);
    jsh_check::expect_equal(blanker.staged_post, 32'h3FF, "BLANK_POST field");
    jsh_check::expect_equal(blanker.commit_rejected(1), 1, "commit of an enable at 1 bit");
    jsh_check::expect_equal(blanker.commit_rejected(2), 0, "commit of an enable at 2 bits");
    blanker.write_ctrl(32'h0);
    jsh_check::expect_equal(blanker.width_rejected(1), 0, "1 bit with the blanker off");
    blanker.write_ctrl(32'h1);
    blanker.accept(1000);
    blanker.write_ctrl(32'h0);
    jsh_check::expect_equal(blanker.width_rejected(1), 1, "1 bit with an enable pending");

    // A flagged sample in a section at w = 0x4000_0000 (a = j): x-hat = j xp, no gradient, no
    // window count
    section = new();
    section.load(32'(notch_ctrl_t'('{mode: NOTCH_FIXED, pole_shift: 4'd5, window_log2: 4'd8,
                                     threshold: 8'd128, default: '0})), 32'h4000_0000);
    section.process(256, 768, o_re, o_im, applied, rose);
    section.process(0, 0, o_re, o_im, applied, rose, 1);
    jsh_check::expect_equal(section.xp_re, -768, "prediction, real part");
    jsh_check::expect_equal(section.xp_im, 256, "prediction, imaginary part");
    jsh_check::expect_equal(section.grad, 0, "gradient of a flagged sample");
    jsh_check::expect_equal(section.count, 1, "window count over a flagged sample");
  endtask

  // Code registers against their recurrences
  task automatic check_codes();
    bit ranging[CODE_LEN + 9];
    bit noise[CODE_LEN + 9];
    string head;
    int ones;

    jsh_math::init();

    // Bit n enters stage 1 at step n, so stage j holds bit n - j
    for (int n = 0; n < 9; n++) begin
      ranging[n] = 1;
      noise[n]   = 1;
    end
    for (int n = 9; n < CODE_LEN + 9; n++) begin
      ranging[n] = ranging[n-5] ^ ranging[n-9];
      noise[n]   = noise[n-4] ^ noise[n-9];
    end
    for (int k = 0; k < CODE_LEN; k++) begin
      jsh_check::expect_equal(jsh_math::ranging_state[k][6], ranging[k+9-7], $sformatf(
                              "ranging chip %0d", k));
      jsh_check::expect_equal(jsh_math::noise_state[k][8], noise[k], $sformatf("noise chip %0d", k
                              ));
      jsh_check::expect_equal(jsh_math::ranging_state[k][7],
                              jsh_math::ranging_state[(k+CODE_LEN-1)%CODE_LEN][6], $sformatf(
                              "previous chip at %0d", k));
      jsh_check::expect_equal(jsh_math::ranging_state[k][5],
                              jsh_math::ranging_state[(k+1)%CODE_LEN][6], $sformatf(
                              "next chip at %0d", k));
    end

    // The ranging code starts 111111100 and is balanced with period 511
    head = "";
    for (int k = 0; k < 9; k++) head = {head, jsh_math::ranging_state[k][6] ? "1" : "0"};
    if (head != "111111100") jsh_check::fail($sformatf("ranging code starts %s", head));
    ones = 0;
    for (int k = 0; k < CODE_LEN; k++) begin
      ones += jsh_math::ranging_state[k][6];
      if (k > 0 && jsh_math::ranging_state[k] == '1) jsh_check::fail("ranging period below 511");
      if (k > 0 && jsh_math::noise_state[k] == '1) jsh_check::fail("noise period below 511");
    end
    jsh_check::expect_equal(ones, 256, "ones in the ranging code");
    jsh_check::expect_equal(jsh_math::step_ranging(jsh_math::ranging_state[CODE_LEN-1]), 9'h1FF,
                            "ranging register after 511 steps");
    jsh_check::expect_equal(jsh_math::step_noise(jsh_math::noise_state[CODE_LEN-1]), 9'h1FF,
                            "noise register after 511 steps");
  endtask

  // Wipe-off table against values worked out separately, and its symmetries
  task automatic check_table();
    int cos_head[8] = '{31, 31, 30, 29, 28, 27, 25, 23};
    int sin_head[8] = '{2, 5, 8, 10, 13, 16, 18, 21};
    int largest;
    int product;
    foreach (cos_head[k]) begin
      jsh_check::expect_equal(jsh_math::cos_table[k], cos_head[k], $sformatf("COS[%0d]", k));
      jsh_check::expect_equal(jsh_math::sin_table[k], sin_head[k], $sformatf("SIN[%0d]", k));
    end
    for (int k = 0; k < 64; k++) begin
      jsh_check::expect_equal(jsh_math::cos_table[k], jsh_math::sin_table[(80-1-k)%64], $sformatf(
                              "COS[%0d] against SIN", k));
      jsh_check::expect_equal(jsh_math::cos_table[63-k], jsh_math::cos_table[k], $sformatf(
                              "COS mirror %0d", k));
      jsh_check::expect_equal(jsh_math::sin_table[63-k], -jsh_math::sin_table[k], $sformatf(
                              "SIN mirror %0d", k));
      jsh_check::expect_equal(jsh_math::cos_table[(k+32)%64], -jsh_math::cos_table[k], $sformatf(
                              "COS half turn %0d", k));
    end
    largest = 0;
    for (int k = 0; k < 64; k++) begin
      for (int s = 0; s < 256; s++) begin
        product = jsh_channel_model::wipe_i[k][s];
        if (product < 0) product = -product;
        if (product > largest) largest = product;
        product = jsh_channel_model::wipe_q[k][s];
        if (product < 0) product = -product;
        if (product > largest) largest = product;
      end
    end
    if (largest > 930) jsh_check::fail($sformatf("wiped sample reaches %0d", largest));
  endtask

  // Sample formats: every code maps one to one onto the odd values of its width
  task automatic check_formats();
    int seen  [int];
    int value;
    jsh_check::expect_equal(jsh_math::decode(0, 1, 0), 1, "1-bit sign-magnitude 0");
    jsh_check::expect_equal(jsh_math::decode(1, 1, 0), -1, "1-bit sign-magnitude 1");
    jsh_check::expect_equal(jsh_math::decode(0, 1, 1), 1, "1-bit two's complement 0");
    jsh_check::expect_equal(jsh_math::decode(1, 1, 1), -1, "1-bit two's complement 1");
    jsh_check::expect_equal(jsh_math::decode(0, 1, 2), -1, "1-bit offset binary 0");
    jsh_check::expect_equal(jsh_math::decode(1, 1, 2), 1, "1-bit offset binary 1");
    jsh_check::expect_equal(jsh_math::decode(4'b1111, 4, 0), -15, "4-bit sign-magnitude 1111");
    jsh_check::expect_equal(jsh_math::decode(4'b0101, 4, 0), 11, "4-bit sign-magnitude 0101");
    jsh_check::expect_equal(jsh_math::decode(4'b1000, 4, 1), -15, "4-bit two's complement 1000");
    jsh_check::expect_equal(jsh_math::decode(4'b0111, 4, 1), 15, "4-bit two's complement 0111");
    jsh_check::expect_equal(jsh_math::decode(4'b0000, 4, 2), -15, "4-bit offset binary 0000");
    jsh_check::expect_equal(jsh_math::decode(4'b1010, 4, 2), 5, "4-bit offset binary 1010");
    jsh_check::expect_equal(jsh_math::decode(3'b110, 3, 0), -5, "3-bit sign-magnitude 110");
    for (int width = 1; width <= 4; width++) begin
      for (int encoding = 0; encoding < 3; encoding++) begin
        seen.delete();
        for (int raw = 0; raw < (1 << width); raw++) begin
          value = jsh_math::decode(4'(raw), width, encoding);
          if (value % 2 == 0 || value > (1 << width) - 1 || value < 1 - (1 << width))
            jsh_check::fail($sformatf(
                            "width %0d encoding %0d code %0d gives %0d", width, encoding, raw, value
                            ));
          seen[value] = 1;
        end
        jsh_check::expect_equal(seen.num(), 1 << width, "distinct values of one format");
      end
    end
  endtask

  task automatic check_words();
    jsh_check::expect_equal(jsh_math::code_word(32'd1000, 32'd1, 32'hFFFF_FFFF, 32'd0), 999,
                            "aiding of -1 rounds down");
    jsh_check::expect_equal(jsh_math::code_word(0, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 0), 32'h007F_FFFF,
                            "largest positive aiding");
    jsh_check::expect_equal(jsh_math::code_word(0, 32'hFFFF_FFFF, 32'h8000_0000, 0), 32'hFF80_0000,
                            "largest negative aiding");
    jsh_check::expect_equal(jsh_math::code_word(5, 32'h1500_0000, -32'sd5000, 7), 32'd10,
                            "aiding of -5000");
    jsh_check::expect_equal(jsh_math::slot_word(32'd100000, 32'd3000, 5'h19, 0), 32'd79000,
                            "slot word of slot number -7");
    jsh_check::expect_equal(jsh_math::slot_word(0, 32'd3000, 5'h19, 0), 32'hFFFF_ADF8,
                            "slot word wraps");
    jsh_check::expect_equal(jsh_math::slot_word(32'd100000, 32'd3000, 5'h19, 13), 32'd118000,
                            "slot word of slot number 6");
  endtask

  // A noiseless code at 16 samples a chip, correlated against a sum written out here
  task automatic check_engine_sums();
    jsh_band_model band;
    jsh_channel_model channel;
    jsh_record record;
    int chip_bit;
    int value_i;
    longint want_p_i;
    longint want_p_q;
    longint want_e_i;
    longint want_h_i;
    longint want_l_i;
    int next_chip;
    int previous_chip;

    band = new(0);
    channel = new(0, band);
    channel.dump_records = 1;
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int k = 0; k < CODE_LEN; k++) begin
        chip_bit = jsh_math::ranging_state[k][6];
        for (int n = 0; n < 16; n++) band.samples.push_back(chip_bit ? 8'h0C : 8'h03);
      end
    end
    // One more sample, and the blanker's delay line behind it
    for (int n = 0; n <= BLANK_DELAY; n++) band.samples.push_back(0);
    channel.loop_regs = new();
    channel.start(0, 0, MODE_OPEN, 0, 16'h8000, 0, 0, 0, 32'h0, 32'h1000_0000, 0, 0, 0);
    channel.run_to(band.count());

    // Sample value (7, 1) at phase index 0 gives wi = 7c*31 + 2 and wq = 31 - 14c
    want_p_i = 0;
    want_p_q = 0;
    want_e_i = 0;
    want_h_i = 0;
    want_l_i = 0;
    for (int k = 0; k < CODE_LEN; k++) begin
      value_i   = jsh_math::ranging_chip(k);
      next_chip = jsh_math::ranging_chip((k + 1) % CODE_LEN);
      want_p_i += 16 * value_i * (7 * value_i * 31 + 2);
      want_p_q += 16 * value_i * (31 - 14 * value_i);
      previous_chip = jsh_math::ranging_chip((k + CODE_LEN - 1) % CODE_LEN);
      want_e_i += 8 * (value_i + next_chip) * (7 * value_i * 31 + 2);
      want_l_i += 8 * (value_i + previous_chip) * (7 * value_i * 31 + 2);
      if (k < 256) want_h_i += 16 * value_i * (7 * value_i * 31 + 2);
    end

    jsh_check::expect_equal(channel.expected.size(), 2, "dumps of two epochs");
    jsh_check::expect_equal(channel.dumps, 2, "dump count");
    foreach (channel.expected[r]) begin
      record = channel.expected[r];
      jsh_check::expect_equal(record.words[1][63:32], r + 1, "dump epoch");
      jsh_check::expect_equal(record.words[2][47:0], (r + 1) * 16 * CODE_LEN, "dump sample");
      jsh_check::expect_equal(record.words[4][63:32], {32'(want_p_i)}, "prompt I");
      jsh_check::expect_equal(record.words[4][31:0], {32'(want_p_q)}, "prompt Q");
      jsh_check::expect_equal(record.words[3][63:32], {32'(want_e_i)}, "early I");
      jsh_check::expect_equal(record.words[5][63:32], {32'(want_l_i)}, "late I");
      jsh_check::expect_equal(record.words[7][63:32], {32'(want_h_i)}, "first-half prompt I");
    end
  endtask

  // Phases after many samples against the integral of the words
  task automatic check_engine_integral();
    jsh_band_model band;
    jsh_channel_model channel;
    bit [31:0] carr_word;
    bit [31:0] code_word;
    bit [31:0] carr_frac;
    bit [31:0] code_frac;
    int chip;
    longint unsigned samples;
    bit [63:0] want_carr;
    longint unsigned position;
    longint unsigned epoch_length;

    for (int trial = 0; trial < 20; trial++) begin
      band = new(0);
      channel = new(0, band);
      samples = 40000 + $urandom_range(0, 5000);
      for (longint unsigned n = 0; n < samples + 1 + BLANK_DELAY; n++) band.samples.push_back(8'($urandom()));
      carr_word = $urandom();
      code_word = $urandom_range(32'h0100_0000, 32'h1080_0000);
      carr_frac = $urandom();
      code_frac = $urandom();
      chip = $urandom_range(0, CODE_LEN - 1);
      channel.loop_regs = new();
      channel.start(0, 0, MODE_OPEN, 0, 16'h1000, 0, 0, 0, carr_word, code_word, chip, code_frac,
                    carr_frac);
      channel.run_to(samples);

      want_carr = 64'(carr_frac) + samples * {{32{carr_word[31]}}, carr_word};
      epoch_length = longint'(CODE_LEN) << 32;
      position = (longint'(chip) << 32) + code_frac + samples * code_word;
      jsh_check::expect_equal(channel.carr, want_carr, "carrier phase after a run");
      jsh_check::expect_equal(channel.epoch, position / epoch_length, "epoch after a run");
      jsh_check::expect_equal(channel.chip, (position % epoch_length) >> 32, "chip after a run");
      jsh_check::expect_equal(channel.code_frac, position[31:0], "fraction after a run");
      jsh_check::expect_equal(channel.dumps, position / epoch_length, "dumps of a run");
      jsh_check::expect_equal(channel.lfsr_p, jsh_math::ranging_state[channel.chip],
                              "ranging register after a run");
    end
  endtask

  // Corrected code phase across the epoch edges
  task automatic check_correction();
    jsh_check::expect_equal(jsh_channel_model::corrected_code(23'd5, 0, 32'h0000_1000, 16'h0001), {
                            23'd4, 9'd510, 32'hFFFF_1000}, "borrow below chip 0");
    jsh_check::expect_equal(jsh_channel_model::corrected_code(23'd5, 510, 32'hFFFF_8000, 16'hFFFF),
                            {23'd6, 9'd0, 32'h0000_8000}, "carry past chip 510");
    jsh_check::expect_equal(jsh_channel_model::corrected_code(23'd0, 0, 32'h0, 16'h0001), {
                            23'h7F_FFFF, 9'd510, 32'hFFFF_0000}, "borrow below epoch 0");
  endtask

  // The loop chapter's worked example
  task automatic check_loop_example();
    jsh_loop_regs regs;
    jsh_loop_channel loop;
    int theta;
    longint magnitude;
    regs = new();
    regs.profiles[0].gains[GAIN_PLL_PROP] = 32'h0008_1661;
    regs.profiles[0].gains[GAIN_PLL_FREQ] = 32'h0010_4C80;
    regs.profiles[0].gains[GAIN_PULL_FREQ] = 32'h000C_9C40;
    regs.profiles[0].gains[GAIN_DLL_PROP] = 32'h0008_0508;

    jsh_loop_math::vector(12000, 5000, theta, magnitude);
    jsh_check::expect_equal(theta, 4118, "theta_P");
    jsh_check::expect_equal(magnitude, 21408, "M_P");
    jsh_loop_math::vector(9000, 3500, theta, magnitude);
    jsh_check::expect_equal(magnitude, 15903, "M_E");
    jsh_loop_math::vector(8000, 3300, theta, magnitude);
    jsh_check::expect_equal(magnitude, 14252, "M_L");
    jsh_loop_math::vector(900, -1300, theta, magnitude);
    jsh_check::expect_equal(magnitude, 2605, "M_N");
    jsh_loop_math::vector(5900, 2600, theta, magnitude);
    jsh_check::expect_equal(theta, 4329, "theta_S");
    jsh_loop_math::vector(6100, 2400, theta, magnitude);
    jsh_check::expect_equal(theta, 3910, "theta_H");
    jsh_check::expect_equal(jsh_loop_math::ratio(30155, 1651), 3586, "DLL ratio");
    jsh_check::expect_equal(jsh_loop_math::term(4118, 32'h0008_1661), 23592022, "PLL_PROP term");
    jsh_check::expect_equal(jsh_loop_math::term(4118, 32'h0010_4C80), 315027, "PLL_FREQ term");
    jsh_check::expect_equal(jsh_loop_math::term(419, 32'h000C_9C40), 1047500, "PULL_FREQ term");
    jsh_check::expect_equal(jsh_loop_math::term(3586, 32'h0008_0508), 4618768, "DLL_PROP term");

    loop = new(regs, MODE_CLOSED, 0, -32'sd123456, 0);
    void'(loop.dump(9000, 3500, 12000, 5000, 8000, 3300, 900, -1300, 6100, 2400));
    jsh_check::expect_equal(loop.f_acc, -64'sd8089449889, "F after the example dump");
    jsh_check::expect_equal(loop.doppler, -64'sd123076, "Doppler of the example update");
    jsh_check::expect_equal(loop.code_corr, 70, "code correction of the example update");

    jsh_check::expect_equal(loop.period_shift, 1, "C/N0 shift of the example, from M_P");
    jsh_check::expect_equal(jsh_loop_math::log2q(572878080 - 8476020), 7444, "log2q of X");
    jsh_check::expect_equal(jsh_loop_math::log2q(8476020), 5891, "log2q of NS");
    jsh_check::expect_equal(((7444 - 5891) * 24660 >>> 13) + jsh_loop_math::offset_table[0], 12354,
                            "C/N0 of the example period");
  endtask

  // Lock metrics, C/N0 period and LOST rule of the loop chapter
  task automatic check_loop_rules();
    jsh_loop_regs regs;
    jsh_loop_channel loop;
    sym_switch_t sync_switch;

    // Phase metric of the example prompt (phi = 4118) from pm = 2^17, shift 6 in every state
    regs = new();
    loop = new(regs, MODE_CLOSED, 0, 0, 0);
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.pm, 130053, "phase metric after a pull-in window");
    jsh_check::expect_equal(loop.phase_lock, 0, "phase lock on the noise level");

    // Set only with frequency lock from before the window: pm from 96000 to 95529, 5970 below 6912
    loop = new(regs, MODE_CLOSED, 0, 0, 0);
    loop.pm = 96000;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.pm, 95529, "phase metric from 96000");
    jsh_check::expect_equal(loop.phase_lock, 0, "phase lock without frequency lock");
    loop = new(regs, MODE_CLOSED, 0, 0, 0);
    loop.pm = 96000;
    loop.freq_lock = 1;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.phase_lock, 1, "phase lock with frequency lock");
    jsh_check::expect_equal(loop.loss, 0, "loss count at the set");

    // In lock the loss count stays at 0 below the reference of 6912, and with a reference of 0
    // it grows by 4118 and clears phase lock at 2^17, putting pm back at the noise level
    loop.state = TRK_PLL;
    loop.loss = 1000;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.loss, 0, "loss count below the reference");
    regs.plock = 32'h0000_1B00;
    loop.loss = (1 << 17) - 4119;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.loss, (1 << 17) - 1, "loss count one below the limit");
    jsh_check::expect_equal(loop.phase_lock, 1, "phase lock held below the limit");
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.phase_lock, 0, "phase lock cleared at the limit");
    jsh_check::expect_equal(loop.pm, 1 << 17, "phase metric after the loss");
    jsh_check::expect_equal(loop.loss, 0, "loss count after the loss");
    regs.plock = 32'h1B00_1B00;

    // A negative frequency metric locks on its magnitude: ef = 0, fm from -4000 to -3750,
    // and -3750 >>> 4 = -235 is inside the lock threshold of 2048. The spread metrics start
    // at the noise level, so they are cleared here to let the signed metric decide.
    loop = new(regs, MODE_CLOSED, 0, 0, 0);
    loop.fm = -4000;
    loop.spread_short = 0;
    loop.spread_long = 0;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(64'(loop.fm), 64'(-64'sd3750), "frequency metric from -4000");
    jsh_check::expect_equal(loop.freq_lock, 1, "frequency lock of a negative metric");
    loop.fm = -80000;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal(loop.freq_lock, 0, "frequency unlock of a negative metric");

    // The C/N0 period ends at 50 one-dump windows
    loop = new(regs, MODE_OPEN, 0, 0, 0);
    for (int k = 1; k <= 50; k++) begin
      void'(loop.dump(0, 0, 12000, 5000, 0, 0, 900, -1300, 0, 0));
      jsh_check::expect_equal(loop.cn0_valid, k == 50, $sformatf("C/N0 valid after %0d windows", k
                              ));
    end
    if (loop.cn0 == 0) jsh_check::fail("C/N0 of a strong prompt reads 0");

    // LOST needs a grown count: with LOST_MS = 0 a good C/N0 keeps the channel
    regs.lost_ms = 0;
    regs.cn0_lost = 32'h0000_0100;
    loop = new(regs, MODE_CLOSED, 0, 0, 0);
    for (int k = 0; k < 50; k++) void'(loop.dump(0, 0, 12000, 5000, 0, 0, 900, -1300, 0, 0));
    if (loop.state == TRK_LOST) jsh_check::fail("LOST with a C/N0 above the threshold");
    regs.cn0_lost = 32'h0000_FFFF;
    for (int k = 0; k < 50; k++) void'(loop.dump(0, 0, 12000, 5000, 0, 0, 900, -1300, 0, 0));
    jsh_check::expect_equal(loop.state, TRK_LOST, "state after a period below the threshold");
    jsh_check::expect_equal(loop.lost_count, 50, "LOST count after one period");

    // A sync switch of a closed-loop channel in pull-in waits a symbol, and takes effect in PLL
    // with a clear loss count
    regs = new();
    loop = new(regs, MODE_CLOSED, 0, 0, 0);
    sync_switch = '0;
    sync_switch.epoch = 12;
    sync_switch.coh_ms = 4'd10;
    sync_switch.sync = 1'b1;
    loop.take_switch(sync_switch);
    loop.dump_epoch = 12;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal({loop.switch_pending, loop.symbol_sync}, 2'b10, "switch held in pull-in");
    jsh_check::expect_equal(loop.switch_epoch, 22, "held switch a symbol later");
    loop.state = TRK_PLL;
    loop.phase_lock = 1;
    loop.dump_epoch = 22;
    void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    jsh_check::expect_equal({loop.switch_pending, loop.symbol_sync}, 2'b01, "switch taken in PLL");
    jsh_check::expect_equal(loop.coh_len, 10, "coherent length after the switch");

    // Leaving PLL at the 10 ms window that closes at epoch 32 returns to 1 ms windows, with the
    // 10 ms pending again at epoch 42
    regs.plock = 32'h0000_1B00;
    loop.loss = (1 << 17) - 100;
    for (int k = 23; k <= 32; k++) begin
      loop.dump_epoch = k;
      void'(loop.dump(0, 0, 12000, 5000, 0, 0, 0, 0, 0, 0));
    end
    jsh_check::expect_equal(loop.state, TRK_PULL_IN, "state after the loss");
    jsh_check::expect_equal({loop.symbol_sync, loop.coh_len}, {1'b0, 32'd1}, "windows after the loss");
    jsh_check::expect_equal({loop.switch_pending, loop.switch_sync}, 2'b11, "switch kept for PLL");
    jsh_check::expect_equal({loop.switch_epoch, 32'(loop.switch_coh)}, {32'd42, 32'd10},
                            "epoch and length of the switch kept");
  endtask

  // Worked examples of the loop processor and bias calibration chapters
  task automatic check_cal_examples();
    int value_i;
    int value_q;
    int hits;
    jsh_cal_window window;
    jsh_cal_start start;
    jsh_cal_config setup;
    bit [31:0] words[NUM_SLOTS];

    jsh_check::expect_equal(jsh_loop_math::ratio(50062719, -4308560), -5642, "calibration q");
    jsh_check::expect_equal(jsh_cal_math::solve_tau(24896717, 25166002, -32'sd62259, 0), 335,
                            "tau with the ideal curve");
    jsh_check::expect_equal(jsh_cal_math::solve_tau(24896717, 25166002, -32'sd68682, 16777216), 367,
                            "tau with the fitted curve");

    // 14 slots, 20 epochs at 20 MS/s: grid step, slot 0 offset and the last sample
    foreach (words[i]) words[i] = 32'h1234_5678;
    setup = jsh_cal_math::configure(words, 32'd109736414, 14, 20);
    jsh_check::expect_equal(setup.offsets[0], 11 * 10737, "carrier offset of slot index 0");
    jsh_check::expect_equal(setup.kend, 400000, "KEND");
    jsh_check::expect_equal(setup.batches, 1, "batches of 14");

    // Sample 0: chip 0 of epoch 0, so slot index 0 adds -COS[0] to I
    jsh_cal_math::slot_sample(0, setup, 0, value_i, value_q);
    jsh_check::expect_equal(value_i, -36, "slot 0 at sample 0, I");
    jsh_check::expect_equal(value_q, 0, "slot 0 at sample 0, Q");
    jsh_cal_math::slot_sample(0, setup, 400001, value_i, value_q);
    jsh_check::expect_equal(value_i, 0, "slot 0 after KEND");

    // S0 = 831 and a latency of 36: block 2, K = -355, slot index 0 in chip 501
    start = jsh_cal_math::start_at(0, 831, 36, setup);
    jsh_check::expect_equal(start.block, 2, "block of the first batch");
    jsh_check::expect_equal(start.k, -355, "K of the first batch");
    jsh_check::expect_equal(start.slot_chip[0], 501, "chip of slot index 0");

    // A window of 20 takes the dumps with epoch fields 2 to 21
    window = new(3, 20);
    hits = 0;
    for (int k = 1; k <= 40; k++) begin
      if (window.dump(k, k, 1, 100, 0, 100, 0, 100, 0, -32'sd62259, 0)) begin
        jsh_check::expect_equal(k, 21, "closing dump");
        hits++;
      end
    end
    jsh_check::expect_equal(hits, 1, "windows closed");
    jsh_check::expect_equal(window.taken, 20, "dumps in the window");
  endtask

  // Coasting of tracking dumps: an aborted run's interval [731, 6582), then the next run's
  // S0 at 6800 with its end not yet known
  task automatic check_cal_coasting();
    jsh_cal_run run = new(1);
    run.on_first_marker(731);
    run.set_finish(6582);
    run.on_first_marker(6800);
    jsh_check::expect_equal(run.coasts(6400, 6553), 1, "dump inside the last interval");
    jsh_check::expect_equal(run.coasts(6400, 6900), 1, "dump across both intervals");
    jsh_check::expect_equal(run.coasts(6582, 6700), 0, "dump between the intervals");
    jsh_check::expect_equal(run.coasts(6582, 6800), 0, "dump ending on the next S0");
    jsh_check::expect_equal(run.coasts(6700, 6801), 1, "dump past the next S0");
    jsh_check::expect_equal(run.coasts(200, 731), 0, "dump ending on the first S0");

    // With a long latency the next run's S0 can lie below the last interval's end, and an
    // abort can end its interval first. A dump that began inside the last interval still coasts.
    run = new(1);
    run.on_first_marker(731);
    run.set_finish(6582);
    run.on_first_marker(6500);
    run.set_finish(6520);
    jsh_check::expect_equal(run.coasts(6550, 6560), 1, "dump past the next run's short interval");
  endtask

  initial begin
    check_loop_example();
    check_cal_examples();
    check_cal_coasting();
    check_loop_rules();
    check_codes();
    check_table();
    check_formats();
    check_words();
    check_engine_sums();
    check_engine_integral();
    check_correction();
    check_blanker_rules();
    if (jsh_check::errors == 0) $display("PASS model self-test");
    else $display("FAIL model self-test: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
