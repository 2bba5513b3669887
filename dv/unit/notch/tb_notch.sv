// CW notch cascade in the sample input against the reference model, one case per +TEST= name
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
  int   adc_period = 50_000;

  always #(CORE_PERIOD / 2) clk = ~clk;
  always #(adc_period / 2) adc_clk = ~adc_clk;

  // DUT
  logic                                  adc_valid = 1'b0;
  logic     [ADC_W-1:0]                  adc_i = '0;
  logic     [ADC_W-1:0]                  adc_q = '0;
  jsh_reg_if reg_bus (.clk(clk));
  logic     [NUM_LANES-1:0]              rd_valid = '0;
  logic     [NUM_LANES-1:0][ADDR_W-1:0]  rd_addr = '0;
  logic     [NUM_LANES-1:0]              rd_ready;
  logic     [NUM_LANES-1:0]              rd_data_valid;
  logic     [NUM_LANES-1:0][RING_WORD_W-1:0] rd_data;
  block_t                                writer_block;
  sidx_t                                 sample_index;
  logic     [GEN_W-1:0]                  timebase_gen;
  logic                                  input_lost;
  logic                                  timebase_irq;
  logic                                  adc_in_reset;
  logic                                  tap_valid;
  sample_t                               tap_sample;
  sidx_t                                 tap_index;
  logic                                  marker_valid;
  sidx_t                                 marker_index;
  logic                                  cal_active = 1'b0;
  sidx_t                                 cal_start = '0;
  sidx_t                                 cal_end = '1;
  logic                                  notch_irq;
  logic                                  tap_notched;

  jsh_sample_in #(
      .BAND(0)
  ) dut (
      .i_adc_clk      (adc_clk),
      .i_adc_rst_n    (adc_rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cal_marker   (1'b0),
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_bus.req),
      .o_reg_rsp      (reg_bus.rsp),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_ready     (rd_ready),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .o_writer_block (writer_block),
      .o_sample_index (sample_index),
      .o_timebase_gen (timebase_gen),
      .o_input_lost   (input_lost),
      .o_timebase_irq (timebase_irq),
      .o_adc_in_reset (adc_in_reset),
      .o_tap_valid    (tap_valid),
      .o_tap_sample   (tap_sample),
      .o_tap_index    (tap_index),
      .o_marker_valid (marker_valid),
      .o_marker_index (marker_index),
      .i_cal_active   (cal_active),
      .i_cal_start    (cal_start),
      .i_cal_end      (cal_end),
      .o_notch_irq    (notch_irq),
      .o_tap_notched  (tap_notched)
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

  // ADC synthesis: noise and up to two tones, quantized to the band's width
  bit adc_enable = 1'b0;
  int width = 4;
  real noise_sigma = 3.0;
  real tone_amplitude[2] = '{0.0, 0.0};
  real tone_step[2] = '{0.0, 0.0};
  real tone_phase[2] = '{0.0, 0.0};
  real sat_amplitude = 0.0;
  real sat_step = 0.0;
  real sat_phase = 0.0;
  real sat_chip = 0.0;
  int code_sign[511];
  longint driven = 0;

  typedef struct {
    int re;
    int im;
    real ref_re;
    real ref_im;
  } driven_t;
  driven_t adc_queue[$];

  function automatic void tone(input int k, input real db, input real cycles_per_sample);
    tone_amplitude[k] = (db <= -100.0) ? 0.0 :
        $sqrt(2.0 * noise_sigma * noise_sigma * (10.0 ** (db / 10.0)));
    tone_step[k] = cycles_per_sample;
    tone_phase[k] = real'($urandom_range(999)) / 1000.0;
  endfunction

  always @(posedge adc_clk) begin
    if (adc_enable && adc_rst_n) begin
      real x_re;
      real x_im;
      driven_t d;
      x_re = noise_sigma * gauss();
      x_im = noise_sigma * gauss();
      for (int k = 0; k < 2; k++) begin
        x_re += tone_amplitude[k] * $cos(2.0 * PI * tone_phase[k]);
        x_im += tone_amplitude[k] * $sin(2.0 * PI * tone_phase[k]);
        tone_phase[k] += tone_step[k];
        tone_phase[k] -= $floor(tone_phase[k]);
      end
      d.ref_re = code_sign[int'($floor(sat_chip))] * $cos(2.0 * PI * sat_phase);
      d.ref_im = -code_sign[int'($floor(sat_chip))] * $sin(2.0 * PI * sat_phase);
      x_re += sat_amplitude * code_sign[int'($floor(sat_chip))] * $cos(2.0 * PI * sat_phase);
      x_im += sat_amplitude * code_sign[int'($floor(sat_chip))] * $sin(2.0 * PI * sat_phase);
      sat_phase += sat_step;
      sat_phase -= $floor(sat_phase);
      sat_chip += 511.0e3 / 20.0e6;
      if (sat_chip >= 511.0) sat_chip -= 511.0;
      d.re = level_of(x_re);
      d.im = level_of(x_im);
      adc_queue.push_back(d);
      adc_valid <= 1'b1;
      adc_i <= ADC_W'(d.re) & ADC_W'((1 << width) - 1);
      adc_q <= ADC_W'(d.im) & ADC_W'((1 << width) - 1);
      driven++;
    end else begin
      adc_valid <= 1'b0;
    end
  end

  // Reference model and the events it needs per sample
  int commit_results[$];
  jsh_notch_cascade model = new();
  bit cal_have = 1'b0;
  longint unsigned cal_s0 = 0;
  longint unsigned cal_e = NO_END;
  bit resync = 1'b1;
  longint resync_index = -1;
  longint unsigned break_index = NO_END;
  longint unsigned expected_next = 0;

  // Per-sample log of the last stretch, for the figures
  longint taps = 0;
  longint taps_notched = 0;
  longint taps_bypassed = 0;
  longint taps_break = 0;
  longint model_rise_samples = 0;
  longint double_rise_samples = 0;
  longint irq_pulses = 0;
  bit record_stream = 1'b0;
  int in_re[$];
  int in_im[$];
  int out_re[$];
  int out_im[$];
  real ref_re[$];
  real ref_im[$];
  bit [31:0] w_trace[$];
  bit [31:0] last_w_seen[NOTCH_SECTIONS];

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_pulses = irq_pulses;
    end else begin
      if (notch_irq) begin
        irq_pulses++;
        if ($test$plusargs("TRACE"))
          $display("trace interrupt pulse at core cycle %0d, last tap %0d", cycle, expected_next - 1);
      end
      if (tap_valid) begin
        longint unsigned index;
        longint jump;
        driven_t d;
        int e_re;
        int e_im;
        bit e_notched;
        bit irq;
        bit brk;
        int rises_before;
        index = longint'(tap_index);
        if (resync) begin
          expected_next = index;
          resync_index = longint'(index);
          resync = 1'b0;
        end
        jump = longint'(index) - longint'(expected_next);
        if (jump < 0) begin
          fail($sformatf("tap index %0d below the expected %0d", index, expected_next));
          jump = 0;
        end
        if (adc_queue.size() < jump + 1) begin
          fail($sformatf("tap index %0d with %0d driven samples left", index, adc_queue.size()));
          adc_queue.delete();
          d = '{re: 0, im: 0, ref_re: 0.0, ref_im: 0.0};
        end else begin
          for (longint k = 0; k <= jump; k++) d = adc_queue.pop_front();
        end
        brk = (jump > 0) || (index == break_index);
        expected_next = index + 1;

        rises_before = model.rises;
        model.process(index, d.re, d.im, brk, in_cal(index), e_re, e_im, e_notched, irq);
        if (model.rises - rises_before > 1) double_rise_samples++;
        if ($test$plusargs("TRACE") && irq)
          $display("trace model rise on sample %0d at core cycle %0d, %0d detectors", index, cycle,
                   model.rises - rises_before);
        taps++;
        taps_notched += e_notched;
        taps_bypassed += model.bypassed;
        taps_break += brk;
        model_rise_samples += irq;
        if (int'(tap_sample.i) != e_re || int'(tap_sample.q) != e_im || tap_notched !== e_notched)
          fail($sformatf("sample %0d in %0d %0d: out %0d %0d notched %0b, model %0d %0d notched %0b",
                         index, d.re, d.im, tap_sample.i, tap_sample.q, tap_notched, e_re, e_im,
                         e_notched));
        if ($test$plusargs("TRACE") && taps < 30)
          $display("trace %0d: in %0d %0d out %0d %0d queue %0d", index, d.re, d.im, tap_sample.i,
                   tap_sample.q, adc_queue.size());
        if (record_stream) begin
          in_re.push_back(d.re);
          in_im.push_back(d.im);
          out_re.push_back(int'(tap_sample.i));
          out_im.push_back(int'(tap_sample.q));
          ref_re.push_back(d.ref_re);
          ref_im.push_back(d.ref_im);
          w_trace.push_back(model.sections[0].w);
        end
      end
    end
  end

  // Register access
  jsh_reg_driver bus = new(reg_bus, BASE);

  function automatic logic [7:0] section_reg(input logic [REG_ADDR_W-1:0] reg0, input int s);
    return 8'(int'(reg0) + s * int'(NOTCH_SECTION_STRIDE));
  endfunction

  // Staging writes, mirrored into the model
  task automatic stage(input int s, input bit [31:0] ctrl, input bit [31:0] freq);
    reg_write(section_reg(REG_NOTCH_CTRL0, s), ctrl);
    model.write_ctrl(s, ctrl);
    reg_write(section_reg(REG_NOTCH_FREQ0, s), freq);
    model.write_freq(s, freq);
  endtask

  task automatic stage_gain(input int gain);
    reg_write(REG_NOTCH_GAIN[7:0], 32'(gain));
    model.write_gain(32'(gain));
  endtask

  // Commit at a sample ahead of (or behind) the index; expect is 0 accepted, 1 late, 2 busy
  task automatic commit_at(input longint unsigned at, input int expect_code);
    reg_rsp_t rsp;
    int code;
    int seen;
    reg_write(REG_NOTCH_AT_LO[7:0], at[31:0]);
    model.write_at_lo(at[31:0]);
    reg_write(REG_NOTCH_AT_HI[7:0], 32'(at >> 32));
    model.write_at_hi(32'(at >> 32));
    code = model.commit(longint'(sample_index));
    if (code != expect_code)
      fail($sformatf("model judges the commit at %0d as %0d with the index at %0d, test expects %0d",
                     at, code, sample_index, expect_code));
    reg_access(1'b1, REG_NOTCH_COMMIT[7:0], 32'h1, rsp);
    seen = rsp.refused ? int'(rsp.rdata[3:0]) : 0;
    if (code == 1) code = 7;
    if (code == 2) code = 4;
    commit_results.push_back(code);
    if (seen != code || rsp.error)
      fail($sformatf("commit at %0d: result %0d (refused %0b), expected %0d", at, seen, rsp.refused,
                     code));
  endtask

  task automatic commit_ahead(input int samples);
    commit_at(longint'(sample_index) + samples, 0);
  endtask

  task automatic wait_commit();
    int guard;
    guard = 0;
    while (model.pending && guard < 1_000_000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  // Pause the ADC, let the pipeline drain and compare every register with the model
  task automatic pause_and_check(input string where);
    bit was_enabled;
    was_enabled = adc_enable;
    adc_enable = 1'b0;
    repeat (400) @(posedge clk);
    check_registers(where);
    adc_enable = was_enabled;
  endtask

  task automatic check_registers(input string where);
    for (int s = 0; s < NOTCH_SECTIONS; s++) begin
      reg_expect(section_reg(REG_NOTCH_W0, s), model.sections[s].w, $sformatf("%s NOTCH_W%0d", where, s));
      reg_expect(section_reg(REG_NOTCH_PIN0, s), model.sections[s].pin,
                 $sformatf("%s NOTCH_PIN%0d", where, s));
      reg_expect(section_reg(REG_NOTCH_POUT0, s), model.sections[s].pout,
                 $sformatf("%s NOTCH_POUT%0d", where, s));
      reg_expect(section_reg(REG_NOTCH_CTRL0, s), model.staged_ctrl[s],
                 $sformatf("%s NOTCH_CTRL%0d", where, s));
      reg_expect(section_reg(REG_NOTCH_FREQ0, s), model.staged_freq[s],
                 $sformatf("%s NOTCH_FREQ%0d", where, s));
    end
    reg_expect(REG_NOTCH_STATUS[7:0], model.status(), $sformatf("%s NOTCH_STATUS", where));
    reg_expect(REG_NOTCH_SATURATED[7:0], model.saturated, $sformatf("%s NOTCH_SATURATED", where));
    reg_expect(REG_NOTCH_GAIN[7:0], 32'(model.staged_gain), $sformatf("%s NOTCH_GAIN", where));
    reg_expect(REG_NOTCH_AT_LO[7:0], model.at[31:0], $sformatf("%s NOTCH_AT_LO", where));
    reg_expect(REG_NOTCH_AT_HI[7:0], 32'(model.at[SAMPLE_IDX_W-1:32]), $sformatf("%s NOTCH_AT_HI", where));
    reg_expect(REG_NOTCH_COMMIT[7:0], 32'h0, $sformatf("%s NOTCH_COMMIT", where));
    // One pulse per sample with a rise, also where both detectors rose
    if (irq_pulses != model_rise_samples)
      fail($sformatf("%s: %0d interrupt pulses, %0d samples with a rise in the model, %0d with two",
                     where, irq_pulses, model_rise_samples, double_rise_samples));
  endtask

  // Resets and breaks, with the ADC paused so no sample is in flight
  task automatic adc_reset_pulse();
    adc_enable = 1'b0;
    repeat (400) @(posedge clk);
    adc_rst_n <= 1'b0;
    repeat (100) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    repeat (200) @(posedge clk);
    wait_adc_side();
    // The paused FIFO lost nothing, and the blanker still holds the last samples before the
    // reset, so the break belongs to the next index and not to the next tap
    break_index = longint'(sample_index);
  endtask

  task automatic overrun_burst(input int samples);
    int saved;
    saved = adc_period;
    adc_period = 6000;
    repeat (samples) @(posedge adc_clk);
    adc_period = saved;
    repeat (4) @(posedge adc_clk);
  endtask

  task automatic core_reset_pulse(input bit access_first_cycle);
    reg_rsp_t rsp;
    adc_enable = 1'b0;
    repeat (400) @(posedge clk);
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    model.reset();
    cal_have = 1'b0;
    cal_active <= 1'b0;
    adc_queue.delete();
    resync = 1'b1;
    break_index = NO_END;
    rst_n <= 1'b1;
    if (access_first_cycle) begin
      // A read issued in the first cycle after the release
      bus.drive_on_falling = 0;
      @(posedge clk);
      reg_access(1'b0, REG_NOTCH_CTRL0[7:0], '0, rsp);
      bus.drive_on_falling = 1;
      if (rsp.rdata !== 32'(NOTCH_CTRL_RESET) && !rsp.refused)
        fail($sformatf("NOTCH_CTRL0 read 0x%08x in the first cycle after reset", rsp.rdata));
    end
    repeat (50) @(posedge clk);
    wait_adc_side();
  endtask

  // The core reset of core_reset_pulse, low at exactly one clock edge, with a read of
  // NOTCH_CTRL0 on the bus at the first edge out of it. The ADC stops 600 ns before, because the
  // samples that so short a reset lets through the input FIFO are not specified, and the samples
  // left in the blanker's delay line are lost with the reset.
  task automatic core_reset_one_edge();
    reg_rsp_t rsp;
    adc_enable = 1'b0;
    repeat (200) @(posedge clk);
    bus.lock.get(1);
    rst_n <= 1'b0;
    @(posedge clk);
    model.reset();
    cal_have = 1'b0;
    cal_active <= 1'b0;
    adc_queue.delete();
    resync = 1'b1;
    resync_index = -1;
    break_index = NO_END;
    rst_n <= 1'b1;
    bus.offer_now(1'b0, REG_NOTCH_CTRL0, '0, 20, rsp);
    if (!rsp.valid)
      fail("no answer to the read offered in the first cycle after the one-cycle reset");
    else if (rsp.error || rsp.rdata !== 32'(NOTCH_CTRL_RESET))
      fail($sformatf("NOTCH_CTRL0 read 0x%08x (error %0b) in the first cycle after the one-cycle reset",
                     rsp.rdata, rsp.error));
    bus.lock.put(1);
    repeat (50) @(posedge clk);
    wait_adc_side();
  endtask

  // The format changes with the ADC paused, so no sample in flight is formatted twice
  task automatic start_adc(input int bits, input real sigma);
    adc_enable = 1'b0;
    repeat (400) @(posedge clk);
    width = bits;
    noise_sigma = sigma;
    reg_write(REG_IN_CTRL[7:0], 32'((1 << 2) | (bits - 1)));
    repeat (20) @(posedge clk);
    wait_adc_side();
    adc_enable = 1'b1;
  endtask

  // Figures on the recorded stream
  function automatic real line_db(input real cycles_per_sample, input bit output_side, input int first);
    real acc_re;
    real acc_im;
    real phase;
    real value_re;
    real value_im;
    int n;
    acc_re = 0.0;
    acc_im = 0.0;
    n = 0;
    for (int k = first; k < in_re.size(); k++) begin
      phase = 2.0 * PI * cycles_per_sample * real'(k);
      value_re = output_side ? real'(2 * out_re[k] + 1) : real'(2 * in_re[k] + 1);
      value_im = output_side ? real'(2 * out_im[k] + 1) : real'(2 * in_im[k] + 1);
      acc_re += value_re * $cos(phase) + value_im * $sin(phase);
      acc_im += value_im * $cos(phase) - value_re * $sin(phase);
      n++;
    end
    return 10.0 * $log10((acc_re * acc_re + acc_im * acc_im) / (real'(n) * real'(n)) + 1.0e-30);
  endfunction

  // Drop of a tone's line from the input to the tap, with the cascade gain taken out
  function automatic real tap_suppression(input real cycles_per_sample);
    return line_db(cycles_per_sample, 0, 0) - line_db(cycles_per_sample, 1, 0) -
        20.0 * $log10(256.0 / real'(model.gain));
  endfunction

  function automatic void clear_stream();
    in_re.delete();
    in_im.delete();
    out_re.delete();
    out_im.delete();
    ref_re.delete();
    ref_im.delete();
    w_trace.delete();
  endfunction

  function automatic longint signed_distance(input bit [31:0] a, input bit [31:0] b);
    bit [31:0] d;
    d = a - b;
    return longint'($signed(d));
  endfunction

  // Samples until w stays within 50 kHz (at 20 MS/s) of the tone, -1 when it leaves at the end
  function automatic longint settle_samples(input bit [31:0] tone_word);
    longint limit;
    longint last_out;
    limit = longint'(50.0e3 / 20.0e6 * 4294967296.0);
    last_out = -1;
    foreach (w_trace[k]) begin
      longint d;
      d = signed_distance(w_trace[k], tone_word);
      if (d > limit || d < -limit) last_out = k;
    end
    if (last_out == w_trace.size() - 1) return -1;
    return last_out + 1;
  endfunction

  function automatic bit [31:0] ctrl_of(input int mode, input int k = 5, input int m = 3,
                                        input int l = 12, input int t = 128, input bit keep = 0);
    return 32'(mode | (k << 4) | (m << 8) | (int'(keep) << 16) | (l << 20) | (t << 24));
  endfunction

  `include "jsh_sample_in_tasks.svh"

  // Cases and coverage
  `include "notch_cases.svh"
  `include "jsh_notch_coverage.svh"

  initial begin
    for (int k = 0; k < 511; k++) code_sign[k] = jsh_math::ranging_chip(k);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "passthrough";
    repeat (5) @(posedge clk);
    adc_rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (50) @(posedge clk);
    run_case(test_name);
    adc_enable = 1'b0;
    repeat (400) @(posedge clk);
    check_registers("end");
    if (taps == 0) fail("no sample reached the tap");
    begin
      jsh_notch_coverage cov = new();
      cov.sample_cascade(model, commit_results);
      cov.report(test_name);
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors over %0d samples", test_name, errors, taps);
      $fatal(1);
    end
    $display("PASS %s: %0d samples, %0d notched, %0d bypassed, %0d after a break, %0d interrupts, %0d %s",
             test_name, taps, taps_notched, taps_bypassed, taps_break, irq_pulses, double_rise_samples,
             "samples with two rises");
    $finish;
  end
endmodule
