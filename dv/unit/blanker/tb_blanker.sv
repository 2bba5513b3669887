// Pulse blanker in the sample input against the reference model, one case per +TEST= name
module tb;
  timeunit 1ps; timeprecision 1ps;

  import jsh_pkg::*;
  import jsh_model_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int CORE_PERIOD = 3000;
  localparam int ADDR_W = $clog2(RING_WORDS);
  localparam logic [15:0] BASE = WIN_INPUT;
  localparam real PI = 3.14159265358979323846;
  localparam longint unsigned NO_END = (64'd1 << SAMPLE_IDX_W) - 1;

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adc_clk = 1'b0;
  logic adc_rst_n = 1'b0;
  int   adc_period = 25_000;

  always #(CORE_PERIOD / 2) clk = ~clk;
  always #(adc_period / 2) adc_clk = ~adc_clk;

  // DUT
  logic             adc_valid = 1'b0;
  logic [ADC_W-1:0] adc_i = '0;
  logic [ADC_W-1:0] adc_q = '0;
  jsh_reg_if reg_bus (.clk(clk));
  logic       [NUM_LANES-1:0]                       rd_valid = '0;
  logic       [NUM_LANES-1:0][          ADDR_W-1:0] rd_addr = '0;
  logic       [NUM_LANES-1:0]                       rd_ready;
  logic       [NUM_LANES-1:0]                       rd_data_valid;
  logic       [NUM_LANES-1:0][     RING_WORD_W-1:0] rd_data;
  logic       [NUM_LANES-1:0][SAMPLES_PER_WORD-1:0] rd_flags;
  block_t                                           writer_block;
  sidx_t                                            sample_index;
  logic       [    GEN_W-1:0]                       timebase_gen;
  logic                                             input_lost;
  logic                                             timebase_irq;
  logic                                             adc_in_reset;
  logic                                             tap_valid;
  sample_t                                          tap_sample;
  sidx_t                                            tap_index;
  logic                                             tap_flag;
  logic                                             marker_valid;
  sidx_t                                            marker_index;
  logic                                             cal_active = 1'b0;
  sidx_t                                            cal_start = '0;
  sidx_t                                            cal_end = '1;
  logic                                             notch_irq;
  logic                                             tap_notched;
  logic                                             blank_irq;

  jsh_sample_in #(
      .BAND(0)
  ) dut (
      .i_adc_clk      (adc_clk),
      .i_adc_rst_n    (adc_rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cal_marker   (adc_valid),
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_bus.req),
      .o_reg_rsp      (reg_bus.rsp),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_ready     (rd_ready),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .o_rd_flags     (rd_flags),
      .o_writer_block (writer_block),
      .o_sample_index (sample_index),
      .o_timebase_gen (timebase_gen),
      .o_input_lost   (input_lost),
      .o_timebase_irq (timebase_irq),
      .o_adc_in_reset (adc_in_reset),
      .o_tap_valid    (tap_valid),
      .o_tap_sample   (tap_sample),
      .o_tap_index    (tap_index),
      .o_tap_flag     (tap_flag),
      .o_marker_valid (marker_valid),
      .o_marker_index (marker_index),
      .i_cal_active   (cal_active),
      .i_cal_start    (cal_start),
      .i_cal_end      (cal_end),
      .o_notch_irq    (notch_irq),
      .o_tap_notched  (tap_notched),
      .o_blank_irq    (blank_irq)
  );

  // Bookkeeping
  int errors = 0;
  longint cycle = 0;
  longint watchdog_cycles = 2_000_000;
  string test_name;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("FAIL %s: watchdog after %0d core cycles", test_name, cycle);
      $fatal(1);
    end
  end

  // ADC synthesis: noise, a tone and a pulse train, quantized to the band's width
  bit  adc_enable = 1'b0;
  int  width = 4;
  real noise_sigma = 3.0;
  real tone_amplitude = 0.0;
  real tone_step = 0.0;
  real tone_phase = 0.0;
  real pulse_amplitude = 0.0;
  int  pulse_period = 0;
  int  pulse_length = 0;
  int  pulse_jitter = 0;
  int  pulse_count = 0;
  int  pulse_left = 0;
  int  pulse_gap = 0;
  real pulse_phase = 0.0;

  typedef struct {
    int re;
    int im;
    bit pulse;
  } driven_t;
  driven_t adc_queue[$];

  function automatic void tone(input real db, input real cycles_per_sample);
    tone_amplitude = (db <= -100.0) ? 0.0 :
        $sqrt(2.0 * noise_sigma * noise_sigma * (10.0 ** (db / 10.0)));
    tone_step = cycles_per_sample;
  endfunction

  // Pulses of a fixed length, db over the noise, starting every period samples plus a jitter
  function automatic void pulses(input real db, input int length, input int period,
                                 input int jitter = 0);
    pulse_amplitude = $sqrt(2.0 * noise_sigma * noise_sigma * (10.0 ** (db / 10.0)));
    pulse_length = length;
    pulse_period = period;
    pulse_jitter = jitter;
    pulse_gap = period / 2;
    pulse_left = 0;
  endfunction

  function automatic void pulses_off();
    pulse_period = 0;
    pulse_left   = 0;
  endfunction

  function automatic driven_t synthesize();
    driven_t d;
    real x_re;
    real x_im;
    x_re = noise_sigma * gauss() + tone_amplitude * $cos(2.0 * PI * tone_phase);
    x_im = noise_sigma * gauss() + tone_amplitude * $sin(2.0 * PI * tone_phase);
    tone_phase += tone_step;
    tone_phase -= $floor(tone_phase);
    d.pulse = 1'b0;
    if (pulse_period > 0) begin
      if (pulse_left == 0 && pulse_gap == 0) begin
        pulse_left = pulse_length;
        pulse_gap  = pulse_period - pulse_length + int'($urandom_range(pulse_jitter));
        pulse_count++;
      end
      if (pulse_left > 0) begin
        x_re += pulse_amplitude * $cos(2.0 * PI * pulse_phase);
        x_im += pulse_amplitude * $sin(2.0 * PI * pulse_phase);
        pulse_phase += 0.0371;
        pulse_left--;
        d.pulse = 1'b1;
      end else begin
        pulse_gap--;
      end
    end
    d.re = level_of(x_re);
    d.im = level_of(x_im);
    return d;
  endfunction

  always @(posedge adc_clk) begin
    if (adc_enable && adc_rst_n) begin
      driven_t d;
      d = synthesize();
      adc_queue.push_back(d);
      adc_valid <= 1'b1;
      adc_i <= ADC_W'(d.re) & ADC_W'((1 << width) - 1);
      adc_q <= ADC_W'(d.im) & ADC_W'((1 << width) - 1);
    end else begin
      adc_valid <= 1'b0;
    end
  end

  // Every sample is marked, so the marker output names each sample at the format stage with its
  // index. The model takes them from here, ahead of the blanker.
  typedef struct {
    longint unsigned index;
    driven_t d;
    bit first_after_break;
  } stamped_t;
  stamped_t stamped[$];
  bit resync = 1'b1;
  bit break_pending = 1'b0;
  longint unsigned expected_next = 0;
  longint stamped_breaks = 0;

  always @(posedge clk) begin
    if (rst_n && marker_valid) begin
      stamped_t s;
      longint   jump;
      s.index = longint'(marker_index);
      if (resync) begin
        expected_next = s.index;
        resync = 1'b0;
      end
      jump = longint'(s.index) - longint'(expected_next);
      if (jump < 0) begin
        fail($sformatf("marker index %0d below the expected %0d", s.index, expected_next));
        jump = 0;
      end
      if (adc_queue.size() < jump + 1) begin
        fail($sformatf("marker index %0d with %0d driven samples left", s.index, adc_queue.size()));
        adc_queue.delete();
        s.d = '{re: 0, im: 0, pulse: 1'b0};
      end else begin
        for (longint k = 0; k <= jump; k++) s.d = adc_queue.pop_front();
      end
      s.first_after_break = (jump > 0) || break_pending;
      stamped_breaks += s.first_after_break;
      break_pending = 1'b0;
      expected_next = s.index + 1;
      stamped.push_back(s);
    end
  end

  // Reference model: blanker, cascade and AGC, in index order
  jsh_blanker_model blanker = new();
  jsh_notch_cascade notch = new();
  bit cal_have = 1'b0;
  longint unsigned cal_s0 = 0;
  longint unsigned cal_e = NO_END;
  int model_width = 2;

  typedef struct {
    jsh_blank_sample_t s;
    int run;
    int out_re;
    int out_im;
    bit notched;
  } expected_t;
  expected_t expected[$];

  // Pulse runs within one segment, numbered as they enter. Only a run of at least 2^L samples
  // is sure to raise the detector, so only samples of runs of 32 or more are judged.
  int entered_run[$];
  int run_length[int];
  int run_id = 0;
  bit run_open = 1'b0;
  int run_segment = 0;
  localparam int JUDGED_RUN = 32;
  longint model_irqs = 0;

  int agc_window = 65536;
  int agc_count = 0;
  int agc_bins[2][4];
  int agc_published[2][4];

  function automatic int magnitude_bin(input int code);
    int v;
    int m;
    v = 2 * code + 1;
    m = ((v < 0 ? -v : v) - 1) / 2;
    return (m == 0) ? 0 : (m == 1) ? 1 : (m <= 3) ? 2 : 3;
  endfunction

  function automatic void agc_take(input jsh_blank_sample_t s);
    if (s.flag) return;
    agc_bins[0][magnitude_bin(s.code_i)]++;
    agc_bins[1][magnitude_bin(s.code_q)]++;
    agc_count++;
    if (agc_count >= agc_window) begin
      agc_published = agc_bins;
      foreach (agc_bins[c, b]) agc_bins[c][b] = 0;
      agc_count = 0;
    end
  endfunction

  function automatic void agc_reset();
    foreach (agc_bins[c, b]) begin
      agc_bins[c][b] = 0;
      agc_published[c][b] = 0;
    end
    agc_count  = 0;
    agc_window = 65536;
  endfunction

  // One stamped sample into the model; a sample that leaves the blanker goes on through the
  // cascade to the expected taps
  function automatic void model_step();
    stamped_t st;
    jsh_blank_sample_t out;
    expected_t e;
    bit irq;
    bit notch_irq_unused;
    bit have_out;
    st = stamped.pop_front();
    have_out =
        blanker.step(st.index, st.d.re, st.d.im, st.first_after_break, in_cal(st.index), out, irq);
    model_irqs += irq;
    if (!st.d.pulse) begin
      run_open = 1'b0;
      entered_run.push_back(0);
    end else begin
      if (!run_open || run_segment != blanker.segment) begin
        run_id++;
        run_length[run_id] = 0;
      end
      run_open = 1'b1;
      run_segment = blanker.segment;
      run_length[run_id]++;
      entered_run.push_back(run_id);
    end
    if (!have_out) return;
    e.s   = out;
    e.run = entered_run.pop_front();
    notch.process(out.index, out.code_i, out.code_q, out.first_after_break, out.in_cal, e.out_re,
                  e.out_im, e.notched, notch_irq_unused, out.flag);
    agc_take(out);
    expected.push_back(e);
  endfunction

  function automatic void model_until(input longint unsigned index);
    while ((expected.size() == 0 || expected[$].s.index < index) && stamped.size() > 0)
    model_step();
  endfunction

  function automatic void model_all();
    while (stamped.size() > 0) model_step();
  endfunction

  // Tap checks against the model. The ring reader's lookups are kept only while it runs.
  bit reader_enable = 1'b0;
  longint taps = 0;
  longint taps_flagged = 0;
  longint taps_released = 0;
  longint pulse_samples = 0;
  longint pulse_missed = 0;
  longint irq_pulses = 0;
  bit record_stream = 1'b0;
  int in_re[$];
  int in_im[$];
  int out_re[$];
  int out_im[$];
  bit out_flag[$];
  longint unsigned tap_flag_of[longint unsigned];
  sample_t tap_code_of[longint unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      if (blank_irq) irq_pulses++;
      if (tap_valid) begin
        longint unsigned index;
        expected_t e;
        index = longint'(tap_index);
        model_until(index);
        if (expected.size() == 0) begin
          fail($sformatf("tap of sample %0d, the model has nothing to hand on", index));
        end else begin
          e = expected.pop_front();
          if (e.s.index != index)
            fail($sformatf("tap of sample %0d, the model hands on %0d", index, e.s.index));
          if (int'(tap_sample.i) != e.out_re || int'(tap_sample.q) != e.out_im || tap_flag !== e.s.flag ||
              tap_notched !== e.notched)
            fail($sformatf(
                 "sample %0d: out %0d %0d flag %0b notched %0b, model %0d %0d flag %0b notched %0b",
                 index,
                 tap_sample.i,
                 tap_sample.q,
                 tap_flag,
                 tap_notched,
                 e.out_re,
                 e.out_im,
                 e.s.flag,
                 e.notched
                 ));
          taps++;
          taps_flagged += e.s.flag;
          taps_released += (e.s.would_flag && !e.s.flag && !e.s.in_cal);
          // A pulse sample must carry a would-be flag where the blanker judged it
          if (e.run != 0 && run_length[e.run] >= JUDGED_RUN && e.s.judged) begin
            pulse_samples++;
            if (!e.s.would_flag) begin
              pulse_missed++;
              if (pulse_missed <= 5)
                fail($sformatf("pulse sample %0d without a would-be flag", index));
            end
          end
          if (reader_enable) begin
            tap_flag_of[index] = tap_flag;
            tap_code_of[index] = tap_sample;
          end
          if (record_stream) begin
            in_re.push_back(e.s.flag ? 0 : int'($signed(4'(e.s.code_i))));
            in_im.push_back(e.s.flag ? 0 : int'($signed(4'(e.s.code_q))));
            out_re.push_back(int'(tap_sample.i));
            out_im.push_back(int'(tap_sample.q));
            out_flag.push_back(tap_flag);
          end
        end
      end
    end
  end

  // Lane 0 reads words of complete blocks and checks codes and flags against the taps
  longint reader_words = 0;
  longint reader_flags_checked = 0;
  longint reader_flags_set = 0;

  initial begin
    forever begin
      longint block;
      int word;
      longint unsigned first;
      @(posedge clk);
      if (!reader_enable || !rst_n || longint'(writer_block) < 4) continue;
      block = longint'(writer_block) - 1 - longint'($urandom_range(2));
      word  = $urandom_range(BLOCK_SAMPLES / SAMPLES_PER_WORD - 1);
      first = longint'(block) * BLOCK_SAMPLES + SAMPLES_PER_WORD * word;
      rd_addr[0]  <= ADDR_W'((first / SAMPLES_PER_WORD) % RING_WORDS);
      rd_valid[0] <= 1'b1;
      do @(posedge clk); while (!rd_ready[0] && rst_n);
      rd_valid[0] <= 1'b0;
      if (!rst_n) continue;
      repeat (RING_RD_LATENCY) @(posedge clk);
      if (!rd_data_valid[0]) begin
        fail("lane 0: no data two cycles after acceptance");
        continue;
      end
      reader_words++;
      for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
        longint unsigned n;
        n = first + j;
        if (!tap_flag_of.exists(n)) continue;
        reader_flags_checked++;
        reader_flags_set += tap_flag_of[n];
        if (rd_flags[0][j] !== tap_flag_of[n][0] ||
            rd_data[0][SAMPLE_W*j+:SAMPLE_W] !== tap_code_of[n])
          fail($sformatf(
               "ring sample %0d: code 0x%02x flag %0b, tapped 0x%02x flag %0b",
               n,
               rd_data[0][SAMPLE_W*j+:SAMPLE_W],
               rd_flags[0][j],
               tap_code_of[n],
               tap_flag_of[n]
               ));
      end
    end
  end

  // Register access
  jsh_reg_driver bus = new(reg_bus, BASE);
  int commit_results[$];
  int width_results[$];

  // Blanker staging writes, mirrored into the model
  task automatic stage(input bit enable, input int window_log2 = 4, input int pre = 15,
                       input int shift = 16, input int ratio = 40, input int post = 32,
                       input int max_length = 4096);
    bit [31:0] ctrl;
    ctrl = 32'(enable) | (32'(window_log2) << 4) | (32'(pre) << 8) | (32'(shift) << 16) |
        (32'(ratio) << 24);
    reg_write(REG_BLANK_CTRL[7:0], ctrl);
    void'(blanker.write(REG_BLANK_CTRL, ctrl));
    reg_write(REG_BLANK_POST[7:0], 32'(post));
    void'(blanker.write(REG_BLANK_POST, 32'(post)));
    reg_write(REG_BLANK_MAXLEN[7:0], 32'(max_length));
    void'(blanker.write(REG_BLANK_MAXLEN, 32'(max_length)));
  endtask

  task automatic stage_mean(input real mean);
    bit [31:0] value;
    value = 32'(longint'(mean * 4194304.0));
    reg_write(REG_BLANK_MEAN[7:0], value);
    void'(blanker.write(REG_BLANK_MEAN, value));
  endtask

  task automatic stage_notch(input int s, input bit [31:0] ctrl, input bit [31:0] freq);
    logic [7:0] base;
    base = 8'(int'(REG_NOTCH_CTRL0) + s * int'(NOTCH_SECTION_STRIDE));
    reg_write(base, ctrl);
    notch.write_ctrl(s, ctrl);
    reg_write(8'(base + 4), freq);
    notch.write_freq(s, freq);
  endtask

  task automatic stage_gain(input int gain);
    reg_write(REG_NOTCH_GAIN[7:0], 32'(gain));
    notch.write_gain(32'(gain));
  endtask

  // A commit judged as the interface orders it: BUSY, COMMIT_LATE, CONFIG_REJECTED
  function automatic int judge_commit(input longint unsigned at, input longint unsigned index_now);
    if (notch.pending || notch.queued.size() > 0) return int'(CMD_BUSY);
    if (at < index_now) return int'(CMD_COMMIT_LATE);
    if (blanker.commit_rejected(model_width)) return int'(CMD_CONFIG_REJECTED);
    notch.accept();
    blanker.accept(at);
    return 0;
  endfunction

  task automatic commit_at(input longint unsigned at, input int expect_code);
    reg_rsp_t rsp;
    int code;
    int seen;
    reg_write(REG_NOTCH_AT_LO[7:0], at[31:0]);
    notch.write_at_lo(at[31:0]);
    reg_write(REG_NOTCH_AT_HI[7:0], 32'(at >> 32));
    notch.write_at_hi(32'(at >> 32));
    code = judge_commit(at, longint'(sample_index));
    if (code != expect_code)
      fail($sformatf(
           "model judges the commit at %0d as %0d with the index at %0d, test expects %0d",
           at,
           code,
           sample_index,
           expect_code
           ));
    reg_access(1'b1, REG_NOTCH_COMMIT[7:0], 32'h1, rsp);
    seen = rsp.refused ? int'(rsp.rdata[3:0]) : 0;
    commit_results.push_back(code);
    if (seen != code || rsp.error)
      fail($sformatf(
           "commit at %0d: result %0d (refused %0b), expected %0d", at, seen, rsp.refused, code));
  endtask

  task automatic commit_ahead(input int samples, input int expect_code = 0);
    commit_at(longint'(sample_index) + samples, expect_code);
  endtask

  // A pending commit has reached the model's cascade
  task automatic wait_commit();
    int guard;
    guard = 0;
    while ((notch.pending || blanker.pending()) && guard < 1_000_000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 1_000_000) fail("commit never taken");
  endtask

  // IN_CTRL with the model's refusal at 1 bit. The ADC pauses around it, so that no sample in
  // flight is formatted with the other width.
  task automatic set_width(input int bits, input int expect_code = 0);
    reg_rsp_t rsp;
    int code;
    int seen;
    bit was_enabled;
    was_enabled = adc_enable;
    adc_enable  = 1'b0;
    repeat (400) @(posedge clk);
    code = blanker.width_rejected(bits) ? int'(CMD_CONFIG_REJECTED) : 0;
    if (code != expect_code)
      fail($sformatf(
           "model judges IN_CTRL of %0d bits as %0d, test expects %0d", bits, code, expect_code));
    reg_access(1'b1, REG_IN_CTRL[7:0], 32'((1 << 2) | (bits - 1)), rsp);
    seen = rsp.refused ? int'(rsp.rdata[3:0]) : 0;
    width_results.push_back(code);
    if (seen != code || rsp.error)
      fail($sformatf(
           "IN_CTRL of %0d bits: result %0d (refused %0b), expected %0d",
           bits,
           seen,
           rsp.refused,
           code
           ));
    if (code == 0) begin
      model_width = bits;
      width = bits;
    end
    adc_enable = was_enabled;
  endtask

  // Pause the ADC, let the pipeline drain, bring the model level and compare every register
  task automatic pause_and_check(input string where);
    bit was_enabled;
    was_enabled = adc_enable;
    adc_enable  = 1'b0;
    repeat (400) @(posedge clk);
    model_all();
    check_registers(where);
    adc_enable = was_enabled;
  endtask

  task automatic check_registers(input string where);
    reg_expect(REG_BLANK_CTRL[7:0], blanker.staged_ctrl, {where, " BLANK_CTRL"});
    reg_expect(REG_BLANK_POST[7:0], blanker.staged_post, {where, " BLANK_POST"});
    reg_expect(REG_BLANK_MAXLEN[7:0], blanker.staged_max_length, {where, " BLANK_MAXLEN"});
    reg_expect(REG_BLANK_MEAN[7:0], blanker.staged_mean, {where, " BLANK_MEAN"});
    // The mean before the first commit after a core reset is not specified
    if (blanker.mean_loaded)
      reg_expect(REG_BLANK_LEVEL[7:0], blanker.mean, {where, " BLANK_LEVEL"});
    reg_expect(REG_BLANK_COUNT[7:0], blanker.flagged_count, {where, " BLANK_COUNT"});
    reg_expect(REG_BLANK_PULSES[7:0], blanker.pulses, {where, " BLANK_PULSES"});
    reg_expect(REG_BLANK_STATUS[7:0], blanker.status(), {where, " BLANK_STATUS"});
    for (int b = 0; b < 4; b++) begin
      reg_expect(8'(REG_IN_AGC_I0 + 4 * b), 32'(agc_published[0][b]), $sformatf(
                 "%s AGC I%0d", where, b));
      reg_expect(8'(REG_IN_AGC_Q0 + 4 * b), 32'(agc_published[1][b]), $sformatf(
                 "%s AGC Q%0d", where, b));
    end
    reg_expect(REG_NOTCH_STATUS[7:0], notch.status(), {where, " NOTCH_STATUS"});
    if (irq_pulses != model_irqs)
      fail($sformatf("%s: %0d release interrupts, the model has %0d", where, irq_pulses, model_irqs
           ));
    if (expected.size() != 0)
      fail($sformatf("%s: %0d samples of the model never tapped", where, expected.size()));
  endtask

  task automatic set_agc_window(input int samples);
    reg_write(REG_IN_AGC_WINDOW[7:0], 32'(samples));
    agc_window = samples;
  endtask

  // ADC reset with the traffic running up to it. The samples in the FIFO are lost, and what the
  // marker output has not named by the end of the flush never got through.
  task automatic adc_reset_in_traffic(input bit access_first_cycle);
    reg_rsp_t rsp;
    bit was_enabled;
    was_enabled = adc_enable;
    @(posedge adc_clk);
    adc_enable = 1'b0;
    adc_rst_n <= 1'b0;
    repeat (20 + $urandom_range(40)) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    if (access_first_cycle) begin
      bus.drive_on_falling = 0;
      @(posedge clk);
      reg_access(1'b0, REG_BLANK_CTRL[7:0], '0, rsp);
      bus.drive_on_falling = 1;
      if (rsp.rdata !== blanker.staged_ctrl)
        fail($sformatf("BLANK_CTRL read 0x%08x in the first cycle after an ADC reset", rsp.rdata));
      if (bus.latency != 2) fail($sformatf("register answered after %0d cycles", bus.latency));
    end
    repeat (100) @(posedge clk);
    wait_adc_side();
    repeat (50) @(posedge clk);
    adc_queue.delete();
    break_pending = 1'b1;
    adc_enable = was_enabled;
  endtask

  // Overrun: the ADC clock runs above the core's rate for a while
  task automatic overrun_burst(input int samples);
    int saved;
    saved = adc_period;
    adc_period = 2000;
    repeat (samples) @(posedge adc_clk);
    adc_period = saved;
    repeat (4) @(posedge adc_clk);
  endtask

  // Core reset in traffic, with a register read waiting in the first cycle after it
  task automatic core_reset_in_traffic(input int length);
    @(posedge clk);
    adc_enable = 1'b0;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    blanker.reset();
    notch.reset();
    agc_reset();
    model_width = 2;
    width = 2;
    cal_have = 1'b0;
    cal_active <= 1'b0;
    adc_queue.delete();
    stamped.delete();
    expected.delete();
    entered_run.delete();
    run_open = 1'b0;
    tap_flag_of.delete();
    tap_code_of.delete();
    irq_pulses = 0;
    model_irqs = 0;
    resync = 1'b1;
    break_pending = 1'b0;
    bus.lock.get(1);
    rst_n <= 1'b1;
    reg_bus.req <= '{valid: 1'b1, write: 1'b0, addr: BASE + REG_BLANK_CTRL, wdata: '0};
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      @(posedge clk);
      if (edge_count < 3 && reg_bus.rsp.valid)
        fail("register answered in or just after the core reset");
      if (edge_count == 3) begin
        if (!reg_bus.rsp.valid) fail("register response missing after the core reset");
        else if (reg_bus.rsp.rdata !== 32'(BLANK_CTRL_RESET))
          fail($sformatf("BLANK_CTRL 0x%08x after the core reset", reg_bus.rsp.rdata));
      end
    end
    reg_bus.req <= '0;
    @(posedge clk);
    bus.lock.put(1);
    wait_adc_side();
    repeat (20) @(posedge clk);
    adc_queue.delete();
  endtask

  // The format changes with the ADC paused, so no sample in flight is formatted twice
  task automatic start_adc(input int bits, input real sigma);
    adc_enable  = 1'b0;
    noise_sigma = sigma;
    set_width(bits);
    repeat (20) @(posedge clk);
    wait_adc_side();
    adc_enable = 1'b1;
  endtask

  // Line of a tone over the unflagged samples of the recorded stream, dB
  function automatic real line_db(input real cycles_per_sample, input bit output_side);
    real acc_re;
    real acc_im;
    real phase;
    real value_re;
    real value_im;
    int  n;
    acc_re = 0.0;
    acc_im = 0.0;
    n = 0;
    for (int k = 0; k < out_re.size(); k++) begin
      if (out_flag[k]) continue;
      phase = 2.0 * PI * cycles_per_sample * real'(k);
      value_re = output_side ? real'(2 * out_re[k] + 1) : real'(2 * in_re[k] + 1);
      value_im = output_side ? real'(2 * out_im[k] + 1) : real'(2 * in_im[k] + 1);
      acc_re += value_re * $cos(phase) + value_im * $sin(phase);
      acc_im += value_im * $cos(phase) - value_re * $sin(phase);
      n++;
    end
    return 10.0 * $log10((acc_re * acc_re + acc_im * acc_im) / (real'(n) * real'(n)) + 1.0e-30);
  endfunction

  function automatic void clear_stream();
    in_re.delete();
    in_im.delete();
    out_re.delete();
    out_im.delete();
    out_flag.delete();
  endfunction

  function automatic bit [31:0] notch_ctrl_of(input int mode, input int k = 5, input int m = 3,
                                              input int l = 12, input int t = 128);
    return 32'(mode | (k << 4) | (m << 8) | (l << 20) | (t << 24));
  endfunction

  `include "jsh_sample_in_tasks.svh"

  // Cases and coverage
  `include "blanker_cases.svh"
  `include "jsh_blanker_coverage.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "edges";
    agc_reset();
    bus.timeout_cycles = 101;
    repeat (5) @(posedge clk);
    adc_rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (50) @(posedge clk);
    wait_adc_side();
    run_case(test_name);
    adc_enable = 1'b0;
    repeat (400) @(posedge clk);
    model_all();
    check_registers("end");
    if (taps == 0) fail("no sample reached the tap");
    if (pulse_missed > 0)
      fail($sformatf("%0d of %0d pulse samples without a would-be flag", pulse_missed, pulse_samples
           ));
    begin
      automatic jsh_blanker_coverage cov = new();
      cov.sample_blanker(blanker);
      foreach (commit_results[k]) cov.sample_result(0, commit_results[k]);
      foreach (width_results[k]) cov.sample_result(1, width_results[k]);
      cov.report(test_name);
    end
    $display(
        "%0d taps, %0d flagged, %0d released, %0d pulses driven, %0d pulse samples judged, %0d ring words (%0d flags, %0d set), %0d breaks, %0d interrupts",
        taps, taps_flagged, taps_released, pulse_count, pulse_samples, reader_words,
        reader_flags_checked, reader_flags_set, stamped_breaks, irq_pulses);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors over %0d samples", test_name, errors, taps);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end
endmodule
