// Closed-loop testbench of the loop processor
module tb;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam int SUBSTEPS = 40;
  localparam real CHIP_RATE = 511.0e3;
  localparam real CARRIER_HZ = 1602.0e6;
  localparam real HALF_SPACING = 0.25;
  localparam real SIGMA_SAMPLE = 16.0;
  localparam int UPDATE_DELAY = 2;
  localparam int CYCLES_PER_EPOCH = 400;

  // Sample rate, set before the first test
  real  fs = 20.0e6;
  int   epoch_samples = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  jsh_reg_if reg_bus (.clk(clk));
  logic ev_valid;
  event_t ev;
  logic ev_ready;
  logic cev_valid;
  chain_event_t cev;
  logic cev_ready;
  logic upd_valid;
  nco_update_t upd;
  logic upd_ready;
  logic [NUM_PROFILES-1:0] profile_in_use;
  logic sym_valid;
  sym_switch_t sym;
  logic [NUM_BANDS-1:0] cal_active;
  sidx_t cal_start[NUM_BANDS];
  sidx_t cal_end[NUM_BANDS];
  logic [3:0] cal_epoch0[NUM_BANDS];
  logic [NUM_BANDS-1:0] cal_first_odd;
  cal_coef_t cal_c1[NUM_BANDS][NUM_SLOTS];
  cal_coef_t cal_c3[NUM_BANDS][NUM_SLOTS];
  logic cal_valid;
  cal_result_t cal_result;

  jsh_loop_proc u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reg_req       (reg_bus.req),
      .o_reg_rsp       (reg_bus.rsp),
      .i_ev_valid      (ev_valid),
      .i_ev            (ev),
      .o_ev_ready      (ev_ready),
      .o_cev_valid     (cev_valid),
      .o_cev           (cev),
      .i_cev_ready     (cev_ready),
      .o_upd_valid     (upd_valid),
      .o_upd           (upd),
      .i_upd_ready     (upd_ready),
      .i_profile_in_use(profile_in_use),
      .i_sym_valid     (sym_valid),
      .i_sym           (sym),
      .i_cal_active    (cal_active),
      .i_cal_start     (cal_start),
      .i_cal_end       (cal_end),
      .i_cal_epoch0    (cal_epoch0),
      .i_cal_first_odd (cal_first_odd),
      .i_cal_c1        (cal_c1),
      .i_cal_c3        (cal_c3),
      .o_cal_valid     (cal_valid),
      .o_cal_result    (cal_result)
  );

  // Watchdog
  longint cycle = 0;
  longint cycle_limit = 1000000;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Random backpressure on the two outputs
  int stall_percent = 0;

  always @(posedge clk) begin
    cev_ready <= ($urandom_range(99) >= stall_percent);
    upd_ready <= ($urandom_range(99) >= stall_percent);
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR %s", text);
  endtask

  // Register access, requests driven from the rising edge
  jsh_reg_driver bus = new(reg_bus);

  initial begin
    bus.drive_on_falling = 0;
    bus.edge_first = 1;
  end

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    reg_rsp_t rsp;
    bus.write(addr, wdata, rsp);
    if (rsp.error || rsp.refused) fail($sformatf("write to %h refused", addr));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
    reg_rsp_t rsp;
    bus.read(addr, rdata, rsp);
    if (rsp.error) fail($sformatf("read of %h answered an error", addr));
  endtask

  // Coefficient as m x 2^(8 - s)
  function automatic logic [31:0] coef(input real value);
    int  shift;
    real scaled;
    shift  = 0;
    scaled = value * 2.0 ** (-8);
    while (scaled < 32768.0 && shift < 31) begin
      scaled = scaled * 2.0;
      shift++;
    end
    if (scaled >= 65535.5) begin
      scaled = scaled / 2.0;
      shift--;
    end
    return {11'b0, 5'(shift), 16'($rtoi(scaled + 0.5))};
  endfunction

  // PLL of bandwidth bn_pll (second or third order), first-order pull-in FLL bn_fll, DLL bn_dll
  task automatic set_profile(input int profile, input real bn_pll, input real bn_fll,
                             input real bn_dll, input int order = 2);
    real words_per_hz;
    real w0;
    logic [15:0] base;
    words_per_hz = 2.0 ** 32 / fs;
    base = 16'(profile * 16'h40) + WIN_LOOP;
    if (order == 3) begin
      w0 = bn_pll / 0.7845;
      reg_write(base + 16'h00, coef(2.4 * w0 * words_per_hz));
      reg_write(base + 16'h04, coef(1.1 * w0 * w0 * 0.001 * words_per_hz));
      reg_write(base + 16'h08, coef(w0 * w0 * w0 * 1.0e-6 * words_per_hz));
    end else begin
      w0 = bn_pll / 0.53;
      reg_write(base + 16'h00, coef(1.414 * w0 * words_per_hz));
      reg_write(base + 16'h04, coef(w0 * w0 * 0.001 * words_per_hz));
      reg_write(base + 16'h08, 32'd0);
    end
    reg_write(base + 16'h0C, coef(4.0 * bn_fll * 0.001 * 2000.0 * words_per_hz));
    reg_write(base + 16'h10, 32'd0);
    reg_write(base + 16'h14, 32'd0);
    reg_write(base + 16'h18, 32'd0);
    reg_write(base + 16'h1C, coef(4.0 * bn_dll * (1.0 - HALF_SPACING) * words_per_hz));
    reg_write(base + 16'h20, 32'd0);
  endtask

  // Signal model
  real cn0_dbhz;
  real true_freq;
  real true_rate;
  real true_phase0;
  real true_code0;
  real rep_phase;
  real rep_freq;
  real rep_code;
  real rep_code_corr_hz;
  int data_bits[$];
  logic signal_on;
  longint pending_sample[$];
  real pending_freq[$];
  real pending_corr[$];
  logic [GEN_W-1:0] gen;
  longint epoch_count;
  real phase_error_mid;
  real code_error_mid;
  real prompt_power_ratio;
  logic debug = 1'b0;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = ($urandom_range(32'hFFFF_FFFE) + 1.0) / 4294967296.0;
    u2 = $urandom_range(32'hFFFF_FFFF) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real true_phase(input real t);
    return true_phase0 + true_freq * t + 0.5 * true_rate * t * t;
  endfunction

  function automatic real triangle(input real x);
    return (x > 1.0 || x < -1.0) ? 0.0 : 1.0 - ((x < 0.0) ? -x : x);
  endfunction

  function automatic real word_to_hz(input logic [31:0] word);
    return $itor($signed(word)) * fs / 2.0 ** 32;
  endfunction

  function automatic int data_sign(input longint epoch);
    int bit_index;
    int meander;
    bit_index = int'(epoch / 20);
    while (data_bits.size() <= bit_index) data_bits.push_back($urandom_range(1));
    meander = int'((epoch / 10) % 2);
    return ((data_bits[bit_index] ^ meander) != 0) ? -1 : 1;
  endfunction

  function automatic logic signed [ACC_W-1:0] to_acc(input real value);
    return ACC_W'($rtoi(value + ((value < 0.0) ? -0.5 : 0.5)));
  endfunction

  // Cross-correlation of the noise-arm code with the ranging code, relative to the prompt's
  // triangle: 3/511 at zero lag, 7/511 and -1/511 one chip to either side
  function automatic real noise_leak(input real tau);
    real c;
    if (tau >= 0.0) c = 3.0 + 4.0 * ((tau > 1.0) ? 1.0 : tau);
    else c = 3.0 - 4.0 * ((tau < -1.0) ? 1.0 : -tau);
    return c / 511.0 / (triangle(tau) + 1.0e-9);
  endfunction

  // Blanked samples as pulse trains: width samples flagged every period samples from start
  // until stop. Trains must not overlap, because their flags are summed.
  typedef struct {
    longint start;
    longint stop;
    longint period;
    longint width;
  } train_t;

  train_t trains[$];
  logic lane_counts = 1'b0;
  blank_counts_t epoch_blank;

  function automatic longint flagged_in(input longint first, input longint last);
    longint count;
    longint skip;
    longint low;
    longint high;
    count = 0;
    foreach (trains[t]) begin
      skip = (first > trains[t].start) ? (first - trains[t].start) / trains[t].period : 0;
      for (
          longint pulse = trains[t].start + skip * trains[t].period;
          pulse < last && pulse < trains[t].stop;
          pulse += trains[t].period
      ) begin
        low = (pulse > first) ? pulse : first;
        high = pulse + trains[t].width;
        if (high > trains[t].stop) high = trains[t].stop;
        if (high > last) high = last;
        if (high > low) count += high - low;
      end
    end
    return count;
  endfunction

  // Samples of the first half-epoch, those below chip 256
  function automatic int first_half_samples();
    return (epoch_samples * 256 + 510) / 511;
  endfunction

  // One epoch of correlator sums: E, P, L, N, H as the lane would dump them. Flagged samples
  // add neither signal nor noise.
  task automatic make_dump(output corr_acc_t acc);
    real amp;
    real sum_i[2];
    real sum_q[2];
    real dt;
    real t0;
    real t_mid;
    real err;
    real tau;
    real sub_samples;
    real sigma_half;
    real mid_error;
    int sign;
    longint sub_start;
    real e_i;
    real e_q;
    real l_i;
    real l_q;
    real sigma_epoch;
    real noise_i;
    real noise_q;
    real noise_half_i;
    real noise_half_q;
    real kept;
    longint sub_end;
    longint epoch_start;
    longint flagged_half[2];

    amp = signal_on ? $sqrt(2.0 * SIGMA_SAMPLE * SIGMA_SAMPLE * (10.0 ** (cn0_dbhz / 10.0)) / fs) :
        0.0;
    sub_samples = epoch_samples / (2.0 * SUBSTEPS);
    dt = sub_samples / fs;
    t0 = epoch_count * (epoch_samples / fs);
    sign = data_sign(epoch_count);
    epoch_start = epoch_count * epoch_samples;
    for (int half = 0; half < 2; half++) begin
      sum_i[half] = 0.0;
      sum_q[half] = 0.0;
      flagged_half[half] = 0;
      for (int k = 0; k < SUBSTEPS; k++) begin
        sub_start = epoch_start + longint'((half * SUBSTEPS + k) * sub_samples);
        sub_end = epoch_start + longint'((half * SUBSTEPS + k + 1) * sub_samples);
        kept = 1.0;
        if (trains.size() > 0) begin
          flagged_half[half] += flagged_in(sub_start, sub_end);
          kept = 1.0 - $itor(flagged_in(sub_start, sub_end)) / $itor(sub_end - sub_start);
        end
        while (pending_sample.size() > 0 && pending_sample[0] <= sub_start) begin
          rep_freq = pending_freq.pop_front();
          rep_code_corr_hz = pending_corr.pop_front();
          void'(pending_sample.pop_front());
        end
        t_mid = t0 + (half * SUBSTEPS + k + 0.5) * dt;
        err   = true_phase(t_mid) - (rep_phase + rep_freq * dt * 0.5);
        if (half == 1 && k == 0) mid_error = err;
        sum_i[half] += kept * amp * sub_samples * $cos(2.0 * PI * err);
        sum_q[half] += kept * amp * sub_samples * $sin(2.0 * PI * err);
        rep_phase += rep_freq * dt;
        rep_code += (CHIP_RATE * (1.0 + rep_freq / CARRIER_HZ) + rep_code_corr_hz) * dt;
      end
    end
    phase_error_mid = mid_error;

    // Code error at the epoch end, signal minus replica in chips
    tau = true_code0 + CHIP_RATE * (1.0 + (true_freq + true_rate * (t0 + 0.001)) / CARRIER_HZ) *
        (t0 + 0.001) - rep_code;
    code_error_mid = tau;
    prompt_power_ratio = signal_on ? triangle(tau) ** 2 * (
        (sum_i[0] + sum_i[1]) ** 2 + (sum_q[0] + sum_q[1]) ** 2) / (amp * epoch_samples) ** 2 : 0.0;
    sigma_epoch = SIGMA_SAMPLE * $sqrt(epoch_samples - 1.0 * (flagged_half[0] + flagged_half[1]));
    noise_i = 0.0;
    noise_q = 0.0;
    for (int half = 0; half < 2; half++) begin
      sigma_half = SIGMA_SAMPLE * $sqrt(epoch_samples / 2.0 - flagged_half[half]);
      noise_half_i = sigma_half * gauss();
      noise_half_q = sigma_half * gauss();
      sum_i[half] = sign * triangle(tau) * sum_i[half] + noise_half_i;
      sum_q[half] = sign * triangle(tau) * sum_q[half] + noise_half_q;
      noise_i += noise_half_i;
      noise_q += noise_half_q;
    end
    e_i = (sum_i[0] + sum_i[1]) * (triangle(tau - HALF_SPACING) / (triangle(tau) + 1.0e-9));
    e_q = (sum_q[0] + sum_q[1]) * (triangle(tau - HALF_SPACING) / (triangle(tau) + 1.0e-9));
    l_i = (sum_i[0] + sum_i[1]) * (triangle(tau + HALF_SPACING) / (triangle(tau) + 1.0e-9));
    l_q = (sum_q[0] + sum_q[1]) * (triangle(tau + HALF_SPACING) / (triangle(tau) + 1.0e-9));
    acc.h_i = to_acc(sum_i[0]);
    acc.h_q = to_acc(sum_q[0]);
    acc.p_i = to_acc(sum_i[0] + sum_i[1]);
    acc.p_q = to_acc(sum_q[0] + sum_q[1]);
    acc.e_i = to_acc(e_i + 0.5 * sigma_epoch * gauss());
    acc.e_q = to_acc(e_q + 0.5 * sigma_epoch * gauss());
    acc.l_i = to_acc(l_i + 0.5 * sigma_epoch * gauss());
    acc.l_q = to_acc(l_q + 0.5 * sigma_epoch * gauss());
    acc.n_i = to_acc(noise_leak(tau) * (sum_i[0] + sum_i[1] - noise_i) + sigma_epoch * gauss());
    acc.n_q = to_acc(noise_leak(tau) * (sum_q[0] + sum_q[1] - noise_q) + sigma_epoch * gauss());

    // Half-epoch counts as the lane gives them
    epoch_blank.first_samples = 16'(first_half_samples());
    epoch_blank.first_blanked = 16'(flagged_in(epoch_start, epoch_start + first_half_samples()));
    epoch_blank.second_samples = 16'(epoch_samples - first_half_samples());
    epoch_blank.second_blanked =
        16'(flagged_in(epoch_start + first_half_samples(), epoch_start + epoch_samples));
  endtask

  // Event driving
  loop_ann_t last_ann;
  real last_prompt_i;
  real last_prompt_q;
  nco_update_t last_upd;
  logic got_upd;
  int coasted_seen;
  blank_counts_t next_blank = '0;

  task automatic send_event(input event_t event_in, input logic expect_upd);
    logic got_cev;
    @(posedge clk);
    ev_valid <= 1'b1;
    ev <= event_in;
    do @(posedge clk); while (!ev_ready);
    ev_valid <= 1'b0;
    got_cev = 1'b0;
    got_upd = 1'b0;
    while (!got_cev || (expect_upd && !got_upd)) begin
      @(posedge clk);
      if (cev_valid && cev_ready) begin
        if (got_cev) fail("second chain event for one input event");
        got_cev  = 1'b1;
        last_ann = cev.loop;
        if (cev.ev != event_in) fail("forwarded event differs from the input");
        if (cev.mtm != '0) fail("meander annotation not zero");
      end
      if (upd_valid && upd_ready) begin
        if (!expect_upd || got_upd) fail("unexpected update");
        got_upd  = 1'b1;
        last_upd = upd;
      end
    end
    repeat (3) begin
      @(posedge clk);
      if (upd_valid) fail("extra update after the event");
    end
  endtask

  task automatic start_channel(input real doppler_hz, input logic [1:0] mode);
    event_t event_in;
    start_payload_t payload;
    gen = gen + 1;
    event_in = '0;
    event_in.kind = EV_START;
    event_in.ch = 6'd3;
    event_in.gen = gen;
    event_in.mode = ch_mode_e'(mode);
    event_in.sample = sidx_t'(epoch_count * epoch_samples);
    payload = '0;
    payload.doppler = 32'($rtoi(doppler_hz * 2.0 ** 32 / fs));
    event_in.payload = PAYLOAD_W'(payload);
    rep_freq = word_to_hz(payload.doppler);
    rep_code_corr_hz = 0.0;
    send_event(event_in, 1'b0);
  endtask

  task automatic run_epoch();
    event_t event_in;
    corr_acc_t acc;
    longint next_sample;
    make_dump(acc);
    epoch_count++;
    next_sample = epoch_count * epoch_samples;
    event_in = '0;
    event_in.kind = EV_DUMP;
    event_in.ch = 6'd3;
    event_in.gen = gen;
    event_in.sample = sidx_t'(next_sample);
    event_in.epoch = 32'(epoch_count);
    event_in.apply_block = block_t'((next_sample >> 8) + 1 + UPDATE_DELAY);
    event_in.payload = acc;
    event_in.blank = lane_counts ? epoch_blank : next_blank;
    send_event(event_in, 1'b1);
    last_prompt_i = $itor(acc.p_i);
    last_prompt_q = $itor(acc.p_q);
    if (last_ann.coasted) coasted_seen++;
    if (last_upd.apply_block != event_in.apply_block) fail("apply block not copied");
    pending_sample.push_back(longint'(last_upd.apply_block) * 256);
    pending_freq.push_back(word_to_hz(last_upd.doppler));
    pending_corr.push_back($itor($signed(last_upd.code_corr)) * fs / 2.0 ** 32);
  endtask

  task automatic new_scenario(input real cn0, input real freq_error_hz, input real code_error);
    cn0_dbhz = cn0;
    true_freq = 1500.0 + freq_error_hz;
    true_rate = 0.0;
    true_phase0 = $urandom_range(999) / 1000.0;
    true_code0 = code_error;
    rep_phase = 0.0;
    rep_code = 0.0;
    signal_on = 1'b1;
    pending_sample.delete();
    pending_freq.delete();
    pending_corr.delete();
    epoch_count = 0;
  endtask

  // Tests
  real formula;

  task automatic jitter_case(input real cn0, input real bn, input int seconds, output real ratio);
    real sum;
    real sum_sq;
    real e;
    real mean;
    real sigma;
    int  count;
    real cn0_lin;
    int  lock_epoch;
    int  pll_run;
    int  settle_epoch;
    int  unlocks;
    int  no_freq_lock;
    // A narrow pull-in FLL: the half-epoch discriminator is too noisy at 35 dB-Hz for more
    set_profile(0, bn, 0.5, 1.0);
    new_scenario(cn0, 2.0, 0.05);
    start_channel(1500.0, 2'd0);
    sum = 0.0;
    sum_sq = 0.0;
    count = 0;
    lock_epoch = -1;
    pll_run = 0;
    settle_epoch = -1;
    unlocks = 0;
    no_freq_lock = 0;

    // Pull-in can enter PLL and fall back while the FLL noise settles, so the
    // measurement starts after one second without leaving PLL
    for (
        int k = 0; (settle_epoch < 0) ? (k < 6000) : (k < settle_epoch + seconds * 1000); k++
    ) begin
      run_epoch();
      if (debug && k % 100 == 0) begin
        $display("  k=%0d state=%0d lock=%0d err=%0.4f", k, last_ann.state, last_ann.phase_lock,
                 phase_error_mid - $floor(phase_error_mid + 0.5));
      end
      if (settle_epoch < 0) begin
        if (lock_epoch < 0 && last_ann.state == TRK_PLL) lock_epoch = k;
        pll_run = (last_ann.state == TRK_PLL) ? pll_run + 1 : 0;
        if (pll_run == 1000) settle_epoch = k + 1;
      end else begin
        if (last_ann.state != TRK_PLL) unlocks++;
        if (!last_ann.freq_lock) no_freq_lock++;
        e = phase_error_mid - $floor(phase_error_mid + 0.5);
        if (e >= 0.25) e -= 0.5;
        if (e < -0.25) e += 0.5;
        sum += e;
        sum_sq += e * e;
        count++;
      end
    end

    if (count == 0) begin
      fail("no steady phase lock within 6 s");
      count = 1;
    end
    if (unlocks != 0) fail($sformatf("%0d dumps out of PLL during the measurement", unlocks));
    if (no_freq_lock != 0) begin
      fail($sformatf("%0d dumps without frequency lock during the measurement", no_freq_lock));
    end
    mean = sum / count;
    sigma = $sqrt(sum_sq / count - mean * mean);
    cn0_lin = 10.0 ** (cn0 / 10.0);
    formula = $sqrt(bn / cn0_lin * (1.0 + 1.0 / (2.0 * 0.001 * cn0_lin))) / (2.0 * PI);
    ratio = sigma / formula;
    $display(
        "JITTER cn0=%0.1f dB-Hz bn=%0.1f Hz T=1 ms: PLL from %0d ms, steady from %0d ms, %0d ms measured, sigma %0.5f cycle, formula %0.5f cycle, ratio %0.3f, %0d ms without frequency lock",
        cn0, bn, lock_epoch, settle_epoch, count, sigma, formula, ratio, no_freq_lock);
    stop_channel();
  endtask

  task automatic stop_channel();
    event_t event_in;
    event_in = '0;
    event_in.kind = EV_STOP;
    event_in.ch = 6'd3;
    event_in.gen = gen;
    event_in.reason = STOP_HOST;
    event_in.sample = sidx_t'(epoch_count * epoch_samples);
    send_event(event_in, 1'b0);
  endtask

  task automatic test_jitter(input int seconds);
    real ratio;
    real cn0_list[2] = '{35.0, 45.0};
    real bn_list [2] = '{10.0, 20.0};
    foreach (cn0_list[i]) begin
      foreach (bn_list[j]) begin
        jitter_case(cn0_list[i], bn_list[j], seconds, ratio);
        if (ratio > 1.15 || ratio < 0.85) begin
          fail($sformatf(
               "jitter at %0.0f dB-Hz, %0.0f Hz is %0.3f of the formula",
               cn0_list[i],
               bn_list[j],
               ratio
               ));
        end
      end
    end
  endtask

  task automatic test_pull_in(input real error_hz);
    int  lock_ms;
    real final_error;
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(45.0, error_hz, 0.1);
    start_channel(1500.0, 2'd0);
    lock_ms = -1;
    for (int k = 0; k < 1500; k++) begin
      run_epoch();
      if (lock_ms < 0 && last_ann.state == TRK_PLL) lock_ms = k;
    end
    final_error = true_freq - word_to_hz(last_upd.doppler);
    $display(
        "PULLIN %0.0f Hz: PLL after %0d ms, final frequency error %0.2f Hz, code error %0.3f chip",
        error_hz, lock_ms, final_error, code_error_mid);
    if (lock_ms < 0 || last_ann.state != TRK_PLL) fail("no phase lock after pull-in");
    if (!last_ann.freq_lock) fail("no frequency lock after pull-in");
    if (final_error > 5.0 || final_error < -5.0) fail("frequency not pulled in");
    if (code_error_mid > 0.1 || code_error_mid < -0.1) fail("code not pulled in");
    stop_channel();
  endtask

  // A 100 Hz step of the signal's frequency in PLL, which the 15 Hz PLL cannot follow. With
  // 1 ms windows the channel must leave PLL within UNLOCK_LIMIT_MS of every step, and over 20
  // or more steps the median must be within UNLOCK_MEDIAN_MS and the 95th percentile within
  // UNLOCK_P95_MS.
  localparam int UNLOCK_LIMIT_MS = 300;
  localparam int UNLOCK_MEDIAN_MS = 100;
  localparam int UNLOCK_P95_MS = 150;

  task automatic test_unlock(input int steps);
    real t_now;
    int  leave_ms;
    int  times[$];
    int  p95;
    set_profile(0, 15.0, 10.0, 1.0);
    for (int n = 0; n < steps; n++) begin
      new_scenario(35.0, 2.0, 0.0);
      start_channel(1500.0, 2'd0);
      for (int k = 0; k < 1500; k++) run_epoch();
      if (last_ann.state != TRK_PLL) fail("no PLL before the frequency step");
      t_now = epoch_count * (epoch_samples / fs);
      true_phase0 = true_phase(t_now) - (true_freq + 100.0) * t_now;
      true_freq += 100.0;
      leave_ms = -1;
      for (int k = 0; k < 3000 && leave_ms < 0; k++) begin
        run_epoch();
        if (last_ann.state != TRK_PLL) leave_ms = k;
      end
      $display("UNLOCK 100 Hz step at 35 dB-Hz: PLL left after %0d ms", leave_ms);
      if (leave_ms < 0 || leave_ms > UNLOCK_LIMIT_MS) begin
        fail($sformatf("phase lock held over %0d ms after the step", UNLOCK_LIMIT_MS));
      end
      times.push_back((leave_ms < 0) ? 3000 : leave_ms);
      stop_channel();
    end
    times.sort();
    p95 = times[(95 * steps + 99) / 100 - 1];
    $display(
        "UNLOCK_SUMMARY %0d steps: PLL left after median %0d ms, 95th percentile %0d ms, fastest %0d ms, slowest %0d ms",
        steps, times[steps/2], p95, times[0], times[$]);
    if (steps >= 20 && times[steps/2] > UNLOCK_MEDIAN_MS) begin
      fail($sformatf("median time to leave PLL over %0d ms", UNLOCK_MEDIAN_MS));
    end
    if (steps >= 20 && p95 > UNLOCK_P95_MS) begin
      fail($sformatf("95th percentile of the time to leave PLL over %0d ms", UNLOCK_P95_MS));
    end
  endtask

  // Pull-in from acquisition results. A trial locks when it enters PLL and stays there for
  // PULLIN_HOLD_MS, and its lock time is that entry.
  localparam int PULLIN_LIMIT_MS = 3000;
  localparam int PULLIN_HOLD_MS = 1000;
  localparam int PULLIN_SWITCH_MS = 2000;
  int switch_wrong_phase = 0;
  int switch_no_sync = 0;

  real pullin_cn0 = 39.0;
  real pullin_pll_bn = 15.0;
  real pullin_fll_bn = 10.0;
  real pullin_dll_bn = 1.0;
  int  pullin_order = 2;
  int  min_percent = 100;

  // Symbol sync as the meander unit declares it with its reset values (SYNC_MIN 200,
  // SYNC_MARGIN 16, SYNC_RATIO 20 and 10 ms windows after sync). The sync check and the
  // return to 1 ms windows are not modelled.
  localparam int SYNC_MIN = 200;
  localparam int SYNC_MARGIN = 16;
  localparam int SYNC_RATIO = 20;
  localparam int SYNC_COH_MS = 10;

  logic switch_model = 1'b0;
  int   sync_hist[10];
  int   sync_compared;
  logic sync_prev_valid;
  real  sync_prev_i;
  real  sync_prev_q;
  int   sync_epoch;
  int   sync_phase;

  task automatic sync_reset();
    foreach (sync_hist[r]) sync_hist[r] = 0;
    sync_compared = 0;
    sync_prev_valid = 1'b0;
    sync_epoch = -1;
    sync_phase = -1;
  endtask

  // One dump through the histogram. The dump with epoch field k = epoch_count has residue
  // k mod 10, and with the testbench's symbols starting at epochs that are multiples of 10
  // the right phase is 1.
  task automatic sync_step();
    int r;
    int best;
    int second;
    longint switch_epoch;
    if (sync_epoch >= 0) return;
    r = int'(epoch_count % 10);
    if (sync_prev_valid) begin
      if (last_prompt_i * sync_prev_i + last_prompt_q * sync_prev_q < 0.0) sync_hist[r]++;
      sync_compared++;
    end
    sync_prev_i = last_prompt_i;
    sync_prev_q = last_prompt_q;
    sync_prev_valid = 1'b1;
    if (sync_compared < SYNC_MIN) return;
    best = 0;
    for (int b = 1; b < 10; b++) if (sync_hist[b] > sync_hist[best]) best = b;
    second = 0;
    for (int b = 0; b < 10; b++) if (b != best && sync_hist[b] > second) second = sync_hist[b];
    if (sync_hist[best] - second < SYNC_MARGIN || 16 * sync_hist[best] < SYNC_RATIO * second) return;
    sync_phase = best;
    sync_epoch = int'(epoch_count);
    switch_epoch = epoch_count + 2 + ((best + 7 - r) % 10);
    send_switch(switch_epoch, SYNC_COH_MS, 1'b1);
  endtask

  // With the switch modelled, a trial locks when the channel has stayed in PLL for
  // PULLIN_HOLD_MS of windows after the switch, and the run's mean Doppler is the one judged.
  task automatic pullin_trial(input int trial, input real freq_error, input real code_error,
                              output int lock_ms);
    int  entry_ms;
    int  pll_run;
    int  long_run;
    int  k;
    real final_error;
    real doppler_sum;
    int  entries;
    int  freq_lock_ms;
    int  run_limit;
    data_bits.delete();
    new_scenario(pullin_cn0, freq_error, code_error);
    start_channel(1500.0, 2'd0);
    sync_reset();
    lock_ms = -1;
    entry_ms = -1;
    pll_run = 0;
    long_run = 0;
    doppler_sum = 0.0;
    entries = 0;
    freq_lock_ms = -1;
    run_limit = PULLIN_LIMIT_MS + PULLIN_HOLD_MS + (switch_model ? PULLIN_SWITCH_MS : 0);
    for (k = 0; k < run_limit && lock_ms < 0; k++) begin
      run_epoch();
      if (switch_model) sync_step();
      if (debug && k % 50 == 0) begin
        $display(
            "  k=%0d state=%0d phase=%0d freq=%0d doppler error %0.1f Hz code error %0.3f chip", k,
            last_ann.state, last_ann.phase_lock, last_ann.freq_lock, true_freq - word_to_hz(
            last_upd.doppler), code_error_mid);
      end
      if (freq_lock_ms < 0 && last_ann.freq_lock) freq_lock_ms = k;
      if (last_ann.state == TRK_PLL) begin
        if (pll_run == 0) begin
          entry_ms = k;
          entries++;
          doppler_sum = 0.0;
        end
        pll_run++;
        if (last_ann.coh_ms == 4'(SYNC_COH_MS)) long_run++;
        doppler_sum += word_to_hz(last_upd.doppler);
      end else begin
        pll_run  = 0;
        long_run = 0;
      end
      if (entry_ms < PULLIN_LIMIT_MS && (switch_model ? long_run == PULLIN_HOLD_MS :
                                        pll_run == PULLIN_HOLD_MS)) begin
        lock_ms = entry_ms;
      end
    end

    // A lock on a false frequency or off the code peak is no lock. The frequency is the mean
    // word over the run, because the last word carries the proportional term.
    final_error = (lock_ms >= 0) ? true_freq - doppler_sum / pll_run :
        true_freq - word_to_hz(last_upd.doppler);
    if (lock_ms >= 0 && (final_error > 5.0 || final_error < -5.0 || code_error_mid > 0.1 ||
                         code_error_mid < -0.1)) begin
      $display("TRIAL %0d false lock: frequency error %0.2f Hz, code error %0.3f chip", trial,
               final_error, code_error_mid);
      lock_ms = -1;
    end
    $display(
        "TRIAL %0d start %0.1f Hz %0.3f chip: %s %0d ms, frequency error %0.2f Hz, frequency lock at %0d ms, %0d PLL entries",
        trial, freq_error, code_error, (lock_ms >= 0) ? "PLL after" : "no lock in",
        (lock_ms >= 0) ? lock_ms : k, final_error, freq_lock_ms, entries);
    if (switch_model) begin
      $display("SWITCH_TRIAL %0d sync at %0d ms on phase %0d, %s", trial, sync_epoch, sync_phase,
               (entry_ms >= 0 && entry_ms < sync_epoch && lock_ms == entry_ms) ?
               "PLL held through the switch" : "PLL entered after the switch");
      if (sync_epoch >= 0 && sync_phase != 1) switch_wrong_phase++;
      if (sync_epoch < 0) switch_no_sync++;
    end
    stop_channel();
  endtask

  // One-sided 95% upper bound of a Poisson mean after n events
  function automatic real poisson_upper(input int n);
    real low;
    real high;
    real mid;
    real term;
    real sum;
    low  = 0.0;
    high = 10.0 * n + 10.0;
    repeat (60) begin
      mid  = (low + high) / 2.0;
      term = $exp(-mid);
      sum  = term;
      for (int k = 1; k <= n; k++) begin
        term = term * mid / k;
        sum += term;
      end
      if (sum > 0.05) low = mid;
      else high = mid;
    end
    return high;
  endfunction

  // Noise alone. A channel runs closed loop for a minute at a time, with LOST held off so that
  // the detectors keep running, and every frequency or phase lock it sets is a false one.
  task automatic test_false_lock(input int seconds);
    int   freq_sets;
    int   phase_sets;
    int   freq_ms;
    int   phase_ms;
    int   total_ms;
    logic freq_before;
    logic phase_before;
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, 32'hFFFF);
    set_profile(0, 15.0, 10.0, 1.0);
    freq_sets = 0;
    phase_sets = 0;
    freq_ms = 0;
    phase_ms = 0;
    total_ms = 0;
    while (total_ms < seconds * 1000) begin
      data_bits.delete();
      new_scenario(30.0, 0.0, 0.0);
      signal_on = 1'b0;
      start_channel(1500.0, 2'd0);
      freq_before  = 1'b0;
      phase_before = 1'b0;
      for (int k = 0; k < 60000 && total_ms < seconds * 1000; k++) begin
        run_epoch();
        total_ms++;
        if (last_ann.freq_lock && !freq_before) freq_sets++;
        if (last_ann.phase_lock && !phase_before) phase_sets++;
        if (last_ann.freq_lock) freq_ms++;
        if (last_ann.phase_lock) phase_ms++;
        freq_before  = last_ann.freq_lock;
        phase_before = last_ann.phase_lock;
        if (last_ann.state == TRK_LOST) fail("LOST while the hold-off runs");
      end
      stop_channel();
    end
    $display(
        "FALSE_LOCK %0d s of noise: frequency lock set %0d times (%0d ms held, rate below %0.2e per s at 95%%), phase lock set %0d times (%0d ms held)",
        total_ms / 1000, freq_sets, freq_ms, poisson_upper(freq_sets) * 1000.0 / total_ms,
        phase_sets, phase_ms);
    if (freq_sets != 0) fail("frequency lock on noise");
    if (phase_sets != 0) fail("phase lock on noise");
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, 32'd500);
  endtask

  // Wilson score interval at 95%
  task automatic rate_interval(input int locked, input int trials, output real low,
                               output real high);
    real p;
    real z;
    real centre;
    real half;
    p = 1.0 * locked / trials;
    z = 1.96;
    centre = (p + z * z / (2.0 * trials)) / (1.0 + z * z / trials);
    half = z * $sqrt(p * (1.0 - p) / trials + z * z / (4.0 * trials * trials)) /
        (1.0 + z * z / trials);
    low = (centre - half > 0.0) ? centre - half : 0.0;
    high = (centre + half < 1.0) ? centre + half : 1.0;
  endtask

  task automatic test_pull_in_acq(input int trials);
    logic [31:0] plock;
    real assist_bn;
    int lock_ms;
    int times[$];
    int failed;
    real freq_error;
    real code_error;
    real low;
    real high;
    int median;
    set_profile(0, pullin_pll_bn, pullin_fll_bn, pullin_dll_bn, pullin_order);
    if ($value$plusargs("plock=%h", plock)) reg_write(WIN_LOOP + REG_LOOP_PLOCK, plock);
    if ($value$plusargs("assist_bn=%f", assist_bn)) begin
      reg_write(WIN_LOOP + 16'h14, coef(4.0 * assist_bn * 0.001 * 2000.0 * 2.0 ** 32 / fs));
    end
    failed = 0;
    for (int n = 0; n < trials; n++) begin
      // The four corners first, then uniform errors with alternating signs
      if (n < 4) begin
        freq_error = (n % 2 == 0) ? 250.0 : -250.0;
        code_error = (n < 2) ? 0.5 : -0.5;
      end else begin
        freq_error = $urandom_range(25000) / 100.0;
        code_error = $urandom_range(5000) / 10000.0;
        if (n % 2 != 0) freq_error = -freq_error;
        if ((n / 2) % 2 != 0) code_error = -code_error;
      end
      pullin_trial(n, freq_error, code_error, lock_ms);
      if (lock_ms >= 0) times.push_back(lock_ms);
      else failed++;
    end
    times.sort();
    median = (times.size() > 0) ? times[times.size()/2] : -1;
    rate_interval(times.size(), trials, low, high);
    $display(
        "PULLIN_ACQ %0.0f dB-Hz, PLL %0.1f Hz order %0d, FLL %0.1f Hz, DLL %0.1f Hz, %0.0f MS/s: %0d of %0d locked (95%% interval %0.4f to %0.4f), PLL after median %0d ms, worst %0d ms",
        pullin_cn0, pullin_pll_bn, pullin_order, pullin_fll_bn, pullin_dll_bn, fs / 1.0e6,
        times.size(), trials, low, high, median, (times.size() > 0) ? times[$] : -1);
    if (switch_model) begin
      $display("SWITCH_SUMMARY %0d trials synced on a wrong phase, %0d never synced",
               switch_wrong_phase, switch_no_sync);
    end
    if (100 * (trials - failed) < min_percent * trials) begin
      fail($sformatf("%0d of %0d trials did not lock", failed, trials));
    end
  endtask

  // With frequency lock the FLL works across windows before symbol sync. A data or meander edge
  // between two windows must not move the frequency, so we compare the Doppler steps at edges
  // with the rest while an FLL assist acts in PLL.
  task automatic test_data_edges();
    real step;
    real edge_sum;
    real other_sum;
    int  edge_count;
    int  other_count;
    real previous;
    real edge_mean;
    real other_mean;
    int  unlocked;
    set_profile(0, 15.0, 10.0, 1.0);
    reg_write(WIN_LOOP + 16'h14, coef(4.0 * 10.0 * 0.001 * 2000.0 * 2.0 ** 32 / fs));
    new_scenario(45.0, 2.0, 0.0);
    start_channel(1500.0, 2'd0);
    for (int k = 0; k < 1000; k++) run_epoch();
    if (last_ann.state != TRK_PLL || !last_ann.freq_lock) fail("no lock before the edge check");

    edge_sum = 0.0;
    other_sum = 0.0;
    edge_count = 0;
    other_count = 0;
    unlocked = 0;
    previous = word_to_hz(last_upd.doppler);
    for (int k = 0; k < 2000; k++) begin
      run_epoch();
      step = word_to_hz(last_upd.doppler) - previous;
      previous = word_to_hz(last_upd.doppler);
      if (last_ann.state != TRK_PLL || !last_ann.freq_lock) unlocked++;
      if (data_sign(epoch_count - 1) != data_sign(epoch_count - 2)) begin
        edge_sum += step;
        edge_count++;
      end else begin
        other_sum += step;
        other_count++;
      end
    end
    edge_mean  = edge_sum / edge_count;
    other_mean = other_sum / other_count;
    $display("EDGES %0d data edges, mean Doppler step %0.3f Hz at edges, %0.3f Hz elsewhere",
             edge_count, edge_mean, other_mean);
    if (unlocked != 0) fail($sformatf("%0d dumps without phase or frequency lock", unlocked));
    if (edge_count < 50) fail("too few data edges");
    if (edge_mean > 1.0 || edge_mean < -1.0) fail("data edges move the frequency");
    reg_write(WIN_LOOP + 16'h14, 32'd0);
    stop_channel();
  endtask

  // The reference is the C/N0 of the prompt the testbench generated: the truth less the
  // loss from its own code and carrier errors, which the estimator sees and cannot remove
  task automatic test_cn0();
    real truth[7] = '{30.0, 35.0, 40.0, 45.0, 50.0, 55.0, 60.0};
    real sum;
    int count;
    real mean;
    real power_sum;
    int power_count;
    real present;
    set_profile(0, 15.0, 10.0, 1.0);
    foreach (truth[i]) begin
      new_scenario(truth[i], 2.0, 0.0);
      start_channel(1500.0, 2'd0);
      sum = 0.0;
      count = 0;
      power_sum = 0.0;
      power_count = 0;
      for (int k = 0; k < 2000; k++) begin
        run_epoch();
        if (k >= 500) begin
          power_sum += prompt_power_ratio;
          power_count++;
        end
        if (k >= 500 && k % 20 == 0) begin
          sum += last_ann.cn0 / 256.0;
          count++;
        end
      end
      mean = sum / count;
      present = truth[i] + 10.0 * $log10(power_sum / power_count);
      $display(
          "CN0 truth %0.1f dB-Hz, %0.2f dB-Hz in the prompt: mean estimate %0.2f dB-Hz, error %0.2f dB, code lock %0d",
          truth[i], present, mean, mean - present, last_ann.code_lock);
      if (mean - present > 1.0 || mean - present < -1.0) fail("C/N0 estimate off by over 1 dB");
      stop_channel();
    end
  endtask

  task automatic test_lost();
    int lost_ms;
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, 32'd200);
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(45.0, 2.0, 0.0);
    start_channel(1500.0, 2'd0);
    for (int k = 0; k < 300; k++) run_epoch();
    if (last_upd.stop) fail("LOST with signal present");
    signal_on = 1'b0;
    lost_ms   = -1;
    for (int k = 0; k < 600 && lost_ms < 0; k++) begin
      run_epoch();
      if (last_upd.stop) lost_ms = k;
    end
    $display("LOST after %0d ms without signal (LOST_MS 200, C/N0 period 50 ms)", lost_ms);
    if (lost_ms < 0) fail("no LOST");
    if (last_ann.state != TRK_LOST) fail("state not LOST");
    // Later dumps keep the stop and the words
    run_epoch();
    if (!last_upd.stop) fail("stop not repeated");
    stop_channel();
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, 32'd500);
  endtask

  task automatic send_switch(input longint switch_epoch, input int coh_ms, input logic sync);
    @(posedge clk);
    sym_valid <= 1'b1;
    sym.ch <= 6'd3;
    sym.gen <= gen;
    sym.epoch <= 32'(switch_epoch);
    sym.coh_ms <= 4'(coh_ms);
    sym.sync <= sync;
    @(posedge clk);
    sym_valid <= 1'b0;
  endtask

  // A sync switch that arrives in pull-in waits for PLL, moving on a symbol at a time, and a
  // channel that leaves PLL goes back to 1 ms windows and takes 10 ms again once back in PLL.
  // LOST is held off, because the 100 Hz step is a whole cycle per 10 ms window, whose sum
  // then holds no signal and would otherwise take the channel to LOST first.
  task automatic test_switch_wait();
    int pll_epoch;
    int long_epoch;
    int leave_epoch;
    int again_epoch;
    logic in_pll;
    real t_now;
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, 32'hFFFF);
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(45.0, 2.0, 0.0);
    start_channel(1500.0, 2'd0);
    run_epoch();
    send_switch(20, 10, 1'b1);
    pll_epoch  = -1;
    long_epoch = -1;
    in_pll = 1'b0;
    while (long_epoch < 0 && epoch_count < 2000) begin
      in_pll = (last_ann.state == TRK_PLL);
      run_epoch();
      if (pll_epoch < 0 && last_ann.state == TRK_PLL) pll_epoch = int'(epoch_count);
      if (last_ann.coh_ms == 4'd10) begin
        long_epoch = int'(epoch_count);
        if (!in_pll) fail("10 ms windows taken out of PLL");
      end
    end
    $display("SWITCH_WAIT PLL at dump %0d, 10 ms windows from dump %0d", pll_epoch, long_epoch);
    if (pll_epoch < 0 || long_epoch < 0) fail("no PLL or no switch to 10 ms");
    else if (long_epoch < pll_epoch || long_epoch < 20 || long_epoch % 10 != 0) begin
      fail("switch not taken at a symbol end after PLL");
    end
    if (pll_epoch > 20 && long_epoch == 20) fail("switch taken in pull-in");

    // Leave PLL by a 100 Hz step, and come back
    repeat (300) run_epoch();
    if (last_ann.state != TRK_PLL || last_ann.coh_ms != 4'd10) fail("no PLL with 10 ms windows");
    t_now = epoch_count * (epoch_samples / fs);
    true_phase0 = true_phase(t_now) - (true_freq + 100.0) * t_now;
    true_freq += 100.0;
    leave_epoch = -1;
    again_epoch = -1;
    while (again_epoch < 0 && epoch_count < 6000) begin
      in_pll = (last_ann.state == TRK_PLL);
      run_epoch();
      if (leave_epoch < 0 && last_ann.state != TRK_PLL) begin
        leave_epoch = int'(epoch_count);
        if (last_ann.coh_ms != 4'd1) fail("10 ms windows kept on leaving PLL");
      end
      if (leave_epoch >= 0 && last_ann.state != TRK_PLL && last_ann.coh_ms != 4'd1) begin
        fail("long windows out of PLL");
      end
      if (debug && epoch_count % 50 == 0) begin
        $display("  k=%0d state=%0d phase=%0d freq=%0d coh=%0d doppler error %0.1f Hz", epoch_count,
                 last_ann.state, last_ann.phase_lock, last_ann.freq_lock, last_ann.coh_ms,
                 true_freq - word_to_hz(last_upd.doppler));
      end
      if (leave_epoch >= 0 && last_ann.coh_ms == 4'd10) begin
        again_epoch = int'(epoch_count);
        if (!in_pll || again_epoch % 10 != 0) fail("switch not taken at a symbol end in PLL");
      end
    end
    $display("SWITCH_WAIT left PLL at dump %0d, 10 ms windows again from dump %0d", leave_epoch,
             again_epoch);
    if (leave_epoch < 0 || again_epoch < 0) fail("no return to 10 ms windows after the loss");
    stop_channel();
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, 32'd500);
  endtask

  // Dumps with flagged samples: coasted exactly when more than half of the
  // epoch or a whole half-epoch was flagged, and the next latch says so
  task automatic send_latch(output loop_ann_t ann);
    event_t event_in;
    event_in = '0;
    event_in.kind = EV_LATCH;
    event_in.ch = 6'd3;
    event_in.gen = gen;
    event_in.sample = sidx_t'(epoch_count * epoch_samples + 7);
    event_in.epoch = 32'(epoch_count);
    send_event(event_in, 1'b0);
    ann = last_ann;
  endtask

  // Declared here and not in the task, because Verilator cannot emit a typedef local to a task
  typedef struct {
    int n1;
    int b1;
    int n2;
    int b2;
    bit coast;
  } blank_case_t;

  task automatic test_blank_coast();
    blank_case_t cases[] = '{
        '{8184, 4092, 8184, 4092, 0},
        '{8184, 4093, 8184, 4092, 1},
        '{8184, 0, 8184, 8184, 1},
        '{100, 100, 16268, 0, 1},
        '{8184, 8183, 8184, 0, 0},
        '{0, 0, 16368, 7000, 0},
        '{16368, 16368, 0, 0, 1},
        '{8184, 1, 8184, 1, 0},
        '{65535, 65534, 65535, 0, 0},
        '{65535, 40000, 65535, 40000, 1}
    };
    logic [31:0] doppler_before;
    loop_ann_t ann;
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(45.0, 2.0, 0.0);
    start_channel(1500.0, 2'd0);
    for (int k = 0; k < 300; k++) run_epoch();
    foreach (cases[c]) begin
      doppler_before = last_upd.doppler;
      next_blank.first_samples = 16'(cases[c].n1);
      next_blank.first_blanked = 16'(cases[c].b1);
      next_blank.second_samples = 16'(cases[c].n2);
      next_blank.second_blanked = 16'(cases[c].b2);
      run_epoch();
      next_blank = '0;
      if (last_ann.coasted != cases[c].coast || last_ann.blanked != cases[c].coast) begin
        fail($sformatf("blank case %0d: coasted %0d blanked %0d, expected %0d", c, last_ann.coasted,
                       last_ann.blanked, cases[c].coast));
      end
      if (cases[c].coast && last_upd.doppler != doppler_before) fail("blanked dump changed the Doppler");
      send_latch(ann);
      if (ann.blanked != cases[c].coast) fail($sformatf("blank case %0d: latch blanked %0d", c, ann.blanked));
      if (ann.coasted) fail("latch marked coasted");
      for (int k = 0; k < 20; k++) run_epoch();
      if (last_ann.blanked) fail("blanked after clean dumps");
      send_latch(ann);
      if (ann.blanked) fail("latch blanked after a clean dump");
    end
    $display("BLANK %0d cases", cases.size());
    stop_channel();
  endtask

  // Bursts of blanked samples on a channel in PLL. Each burst is followed by BURST_AFTER_MS of
  // clean dumps, and the largest true phase error over them must stay within
  // BURST_PHASE_BOUND cycle.
  localparam int BURST_AFTER_MS = 300;
  localparam real BURST_PHASE_BOUND = 0.1;

  int burst_train_ms = 200;
  int burst_dense_ms = 20;

  function automatic logic coast_rule(input blank_counts_t counts);
    int flagged;
    int samples;
    flagged = int'(counts.first_blanked) + int'(counts.second_blanked);
    samples = int'(counts.first_samples) + int'(counts.second_samples);
    return (2 * flagged > samples) ||
        (counts.first_samples != 0 && counts.first_blanked == counts.first_samples) ||
        (counts.second_samples != 0 && counts.second_blanked == counts.second_samples);
  endfunction

  function automatic real folded_phase_error();
    real e;
    e = phase_error_mid - $floor(phase_error_mid + 0.5);
    if (e >= 0.25) e -= 0.5;
    if (e < -0.25) e += 0.5;
    return e;
  endfunction

  // Runs the dumps of the trains in hand until their last flagged sample, then the clean dumps
  task automatic burst_run(input string name, input real cn0);
    longint burst_end;
    logic [31:0] doppler_before;
    int dumps;
    int coasted;
    int wrong_coast;
    int lock_drops;
    int doppler_moves;
    real e;
    real largest;
    loop_ann_t ann;
    logic expect_coast;
    burst_end = 0;
    foreach (trains[t]) if (trains[t].stop > burst_end) burst_end = trains[t].stop;
    dumps = 0;
    coasted = 0;
    wrong_coast = 0;
    lock_drops = 0;
    doppler_moves = 0;
    largest = 0.0;

    while (epoch_count * epoch_samples < burst_end + BURST_AFTER_MS * epoch_samples) begin
      doppler_before = last_upd.doppler;
      run_epoch();
      expect_coast = coast_rule(epoch_blank);
      if (last_ann.coasted != expect_coast || last_ann.blanked != expect_coast) begin
        wrong_coast++;
        fail($sformatf("%s: dump %0d with counts %0d/%0d %0d/%0d coasted %0d blanked %0d", name,
                       epoch_count, epoch_blank.first_blanked, epoch_blank.first_samples,
                       epoch_blank.second_blanked, epoch_blank.second_samples, last_ann.coasted,
                       last_ann.blanked));
      end
      if (last_ann.coasted) begin
        coasted++;
        if (last_upd.doppler != doppler_before) doppler_moves++;
      end
      if (last_ann.state != TRK_PLL || !last_ann.phase_lock || !last_ann.freq_lock ||
          !last_ann.code_lock || last_upd.stop) begin
        lock_drops++;
      end
      if ((epoch_count - 1) * epoch_samples < burst_end) begin
        dumps++;
      end else begin
        e = folded_phase_error();
        if (e < 0.0) e = -e;
        if (e > largest) largest = e;
      end
      if (epoch_count * epoch_samples == burst_end) begin
        send_latch(ann);
        if (ann.blanked != expect_coast || ann.coasted) begin
          fail($sformatf("%s: latch after the burst blanked %0d coasted %0d", name, ann.blanked,
                         ann.coasted));
        end
      end
    end
    trains.delete();

    $display(
        "BURST %s at %0.0f dB-Hz: %0d dumps, %0d coasted, %0d against the rule, %0d out of lock, largest phase error after %0.4f cycle",
        name, cn0, dumps, coasted, wrong_coast, lock_drops, largest);
    if (lock_drops != 0) fail($sformatf("%s: %0d dumps out of PLL or a lock", name, lock_drops));
    if (doppler_moves != 0) begin
      fail($sformatf("%s: %0d coasted dumps moved the Doppler", name, doppler_moves));
    end
    if (largest > BURST_PHASE_BOUND) begin
      fail($sformatf("%s: phase error %0.4f cycle after the burst", name, largest));
    end
  endtask

  task automatic burst_case(input real cn0);
    int held;
    longint now;
    longint period;
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(cn0, 2.0, 0.05);
    lane_counts = 1'b1;
    start_channel(1500.0, 2'd0);

    // PLL with every lock for 500 ms
    held = 0;
    for (int k = 0; k < 5000 && held < 500; k++) begin
      run_epoch();
      if (last_ann.state == TRK_PLL && last_ann.phase_lock && last_ann.freq_lock &&
          last_ann.code_lock) begin
        held++;
      end else begin
        held = 0;
      end
    end
    $display("BURST pull-in at %0.0f dB-Hz: locked by %0d ms", cn0, epoch_count);
    if (held < 500) begin
      fail($sformatf("no steady lock at %0.0f dB-Hz before the bursts", cn0));
      lane_counts = 1'b0;
      stop_channel();
      return;
    end

    // Two whole epochs
    now = epoch_count * epoch_samples;
    trains.push_back('{now, now + 2 * epoch_samples, 2 * epoch_samples, 2 * epoch_samples});
    burst_run("whole", cn0);

    // Second halves of four epochs, then first halves of four
    now = epoch_count * epoch_samples;
    trains.push_back('{now + first_half_samples(), now + 4 * epoch_samples, epoch_samples,
                       epoch_samples - first_half_samples()});
    now += 4 * epoch_samples;
    trains.push_back('{now, now + 4 * epoch_samples, epoch_samples, first_half_samples()});
    burst_run("halves", cn0);

    // Pulse trains at 10% and 60% duty, five pulses an epoch from a random offset
    period = epoch_samples / 5;
    now = epoch_count * epoch_samples + $urandom_range(int'(period) - 1);
    trains.push_back('{now, now + burst_train_ms * epoch_samples, period, period / 10});
    burst_run("duty10", cn0);

    now = epoch_count * epoch_samples + $urandom_range(int'(period) - 1);
    trains.push_back('{now, now + burst_dense_ms * epoch_samples, period, 6 * period / 10});
    burst_run("duty60", cn0);

    lane_counts = 1'b0;
    stop_channel();
  endtask

  task automatic test_coast_and_switch();
    logic [31:0] doppler_before;
    int windows;
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(45.0, 2.0, 0.0);
    start_channel(1500.0, 2'd0);
    for (int k = 0; k < 400; k++) run_epoch();

    // Calibration interval over epochs 410 to 430
    coasted_seen = 0;
    @(posedge clk);
    cal_active[0] <= 1'b1;
    cal_start[0] <= sidx_t'(410 * epoch_samples + 100);
    cal_end[0] <= sidx_t'(430 * epoch_samples - 100);
    for (int k = 0; k < 10; k++) run_epoch();
    doppler_before = last_upd.doppler;
    for (int k = 0; k < 20; k++) begin
      run_epoch();
      if (!last_ann.coasted) fail($sformatf("epoch %0d not coasted", epoch_count));
      if (last_upd.doppler != doppler_before) fail("coasted update changed the Doppler");
    end
    @(posedge clk);
    cal_active[0] <= 1'b0;
    run_epoch();
    if (last_ann.coasted) fail("coasting after the interval");
    $display("COAST %0d dumps coasted", coasted_seen);
    if (coasted_seen != 20) fail("coasted count");

    // Symbol sync with 10 ms windows from epoch 460
    for (int k = 0; k < 20; k++) run_epoch();
    send_switch(460, 10, 1'b1);
    while (epoch_count < 460) run_epoch();
    windows = 0;
    for (int k = 0; k < 500; k++) begin
      doppler_before = last_upd.doppler;
      run_epoch();
      if (last_ann.coh_ms != 4'd10) fail("coherent length not 10 after the switch");
      if ((epoch_count - 460) % 10 != 0 && last_upd.doppler != doppler_before) begin
        fail("update changed inside a window");
      end
      if ((epoch_count - 460) % 10 == 0) windows++;
    end
    $display("SWITCH 10 ms windows: %0d windows, state %0d, phase lock %0d, C/N0 %0.2f", windows,
             last_ann.state, last_ann.phase_lock, last_ann.cn0 / 256.0);
    if (last_ann.state != TRK_PLL) fail("lost the PLL after the switch to 10 ms");
    stop_channel();
  endtask

  // Interval ports as the sequencer drives them. S0 opens an interval whose end is not yet
  // known, S1 sets the end while the run is active, and a run without S1 gets its end in the
  // cycle in which the run ends.
  task automatic cal_open(input int band, input longint s0);
    @(posedge clk);
    cal_active[band] <= 1'b1;
    cal_start[band] <= sidx_t'(s0);
    cal_end[band] <= '1;
    @(posedge clk);
  endtask

  task automatic cal_set_end(input int band, input longint finish);
    @(posedge clk);
    cal_end[band] <= sidx_t'(finish);
    @(posedge clk);
  endtask

  task automatic cal_close(input int band, input logic with_end, input longint finish);
    @(posedge clk);
    cal_active[band] <= 1'b0;
    if (with_end) cal_end[band] <= sidx_t'(finish);
    @(posedge clk);
  endtask

  task automatic coast_step(input string what, input logic expected);
    logic [31:0] doppler_before;
    doppler_before = last_upd.doppler;
    run_epoch();
    if (last_ann.coasted !== expected) begin
      fail($sformatf("dump %0d (%s): coasted %0d, expected %0d", epoch_count, what, last_ann.coasted,
                     expected));
    end
    if (expected && last_upd.doppler != doppler_before) fail("coasted update changed the Doppler");
  endtask

  // Dumps of an interval that are taken after the next run's S0 has arrived, a dump between two
  // intervals, and the end of a run without S1. On the large build band 1 holds an interval over
  // all of it, which must not coast a dump of band 0.
  task automatic test_cal_intervals();
    longint base;
    set_profile(0, 15.0, 10.0, 1.0);
    new_scenario(45.0, 2.0, 0.0);
    start_channel(1500.0, 2'd0);
    if (NUM_BANDS > 1) cal_open(1, 0);
    for (int k = 0; k < 50; k++) coast_step("before any interval", 1'b0);
    base = epoch_count * epoch_samples;
    coasted_seen = 0;

    // Interval A, then B's S0 before the last dumps of A are taken
    cal_open(0, base + 50);
    coast_step("A open", 1'b1);
    cal_set_end(0, base + 3 * epoch_samples - 100);
    cal_close(0, 1'b0, 0);
    cal_open(0, base + 4 * epoch_samples + 5000);
    coast_step("A after B's S0", 1'b1);
    coast_step("A after B's S0, last", 1'b1);
    coast_step("between A and B", 1'b0);
    coast_step("B open", 1'b1);

    // B ends without S1
    cal_close(0, 1'b1, base + 6 * epoch_samples + 300);
    coast_step("B", 1'b1);
    coast_step("B, last", 1'b1);
    coast_step("after B", 1'b0);

    // C makes B the older interval
    cal_open(0, base + 9 * epoch_samples + 1000);
    coast_step("after B, C known", 1'b0);
    coast_step("C open", 1'b1);
    cal_set_end(0, base + 10 * epoch_samples + 200);
    cal_close(0, 1'b0, 0);
    coast_step("C, last", 1'b1);
    coast_step("after C", 1'b0);

    if (NUM_BANDS > 1) cal_close(1, 1'b1, 1);
    $display("INTERVALS %0d dumps, %0d coasted", epoch_count, coasted_seen);
    stop_channel();
  endtask

  task automatic test_registers();
    logic [31:0] rdata;
    reg_rsp_t rsp;
    reg_read(WIN_LOOP + REG_LOOP_PLOCK, rdata);
    if (rdata != 32'h1B00_1B00) fail("PLOCK reset value");
    profile_in_use <= 4'b0010;
    bus.write(WIN_LOOP + 16'h0040, 32'h1234, rsp);
    if (!rsp.refused || rsp.rdata[3:0] != CMD_WRITE_LOCKED) fail("locked profile write not refused");
    profile_in_use <= 4'b0000;
    bus.write(WIN_LOOP + 16'h0040, 32'h0005_1234, rsp);
    reg_read(WIN_LOOP + 16'h0040, rdata);
    if (rdata != 32'h0005_1234) fail("profile read-back");
    bus.read(WIN_LOOP + 16'h0180, rdata, rsp);
    if (!rsp.error) fail("unmapped offset did not answer an error");
    reg_read(WIN_LOOP + REG_LOOP_CH0 + 16'd8 * 16'd3, rdata);
    $display("REGS channel 3 state word %h", rdata);
    test_channel_words();
  endtask

  // Expected channel state word, no locks and no C/N0 yet
  function automatic logic [31:0] state_word(input trk_state_e state, input logic [3:0] coh);
    return {16'd0, 4'd0, coh, 2'd0, 4'b0000, 2'(state)};
  endfunction

  task automatic channel_event(input ev_kind_e kind, input int ch, input ch_mode_e mode,
                               input logic [31:0] doppler);
    event_t event_in;
    start_payload_t payload;
    event_in = '0;
    event_in.kind = kind;
    event_in.ch = ch_t'(ch);
    event_in.gen = gen_t'(1);
    event_in.mode = mode;
    if (kind == EV_STOP) event_in.reason = STOP_HOST;
    if (kind == EV_START) begin
      payload = '0;
      payload.doppler = doppler;
      event_in.payload = PAYLOAD_W'(payload);
    end
    send_event(event_in, 1'b0);
  endtask

  // Two running channels are read back to back after the sequencer has last
  // read a third one. The state RAM holds the word of its last read, so a
  // register read that issues no read of its own would see the third channel.
  task automatic test_channel_words();
    localparam int CHANNELS = 3;
    int channel[CHANNELS] = '{5, 9, 11};
    ch_mode_e mode[CHANNELS] = '{MODE_CLOSED, MODE_CAL, MODE_CLOSED};
    logic [31:0] doppler[CHANNELS] = '{32'h0001_2345, 32'hFFFE_D0C0, 32'h0000_4321};
    logic [31:0] expected_state[CHANNELS];
    logic [31:0] read_state[CHANNELS];
    logic [31:0] read_doppler[CHANNELS];

    for (int i = 0; i < CHANNELS; i++) begin
      channel_event(EV_START, channel[i], mode[i], doppler[i]);
      expected_state[i] = state_word(mode[i] == MODE_CAL ? TRK_CAL : TRK_PULL_IN, 4'd1);
    end
    channel_event(EV_LATCH, channel[2], mode[2], '0);

    // No event between the reads
    for (int i = 0; i < 2; i++) begin
      reg_read(WIN_LOOP + REG_LOOP_CH0 + LOOP_CH_STRIDE * 16'(channel[i]), read_state[i]);
    end
    for (int i = 0; i < 2; i++) begin
      reg_read(WIN_LOOP + REG_LOOP_CH0 + LOOP_CH_STRIDE * 16'(channel[i]) + 16'd4, read_doppler[i]);
    end

    for (int i = 0; i < 2; i++) begin
      if (read_state[i] !== expected_state[i]) begin
        fail($sformatf("channel %0d state word %h, expected %h", channel[i], read_state[i],
                       expected_state[i]));
      end
      if (read_doppler[i] !== doppler[i]) begin
        fail($sformatf("channel %0d Doppler word %h, expected %h", channel[i], read_doppler[i],
                       doppler[i]));
      end
    end

    $display("REGS channels %0d and %0d after channel %0d: state words %h %h, Doppler words %h %h",
             channel[0], channel[1], channel[2], read_state[0], read_state[1], read_doppler[0],
             read_doppler[1]);

    for (int i = 0; i < CHANNELS; i++) channel_event(EV_STOP, channel[i], mode[i], '0);
  endtask

  // Calibration: every slot of a band at once, with the generator's signs
  localparam real CAL_SPACING = 0.1;
  localparam real CHIP_NS = 1.0e9 / CHIP_RATE;
  localparam int CAL_SLOTS = 14;
  localparam int CAL_CHANNELS = CAL_SLOTS * NUM_BANDS;

  real cal_delay[CAL_CHANNELS];
  real cal_phase[CAL_CHANNELS];
  real cal_cross[CAL_CHANNELS][CAL_CHANNELS][6];
  real cal_sum[CAL_CHANNELS][6];
  int cal_first_slot[NUM_BANDS];
  int cal_dump_k;
  int cal_result_k[CAL_CHANNELS];
  cal_result_t cal_results[CAL_CHANNELS];
  int cal_result_count[CAL_CHANNELS];

  // Window of each band in epochs, EW = 10 (w + 1)
  int cal_window[NUM_BANDS];

  // A cross term of slot j in channel ch turns a whole number of times over
  // the window, as a carrier offset of the test signal does, and so cancels
  // only when the window is summed exactly
  function automatic real cal_turn(input int ch, input int j, input int k);
    int window;
    window = cal_window[ch / CAL_SLOTS];
    return $cos(2.0 * PI * (1 + (ch + 3 * j) % (window - 1)) * (k - 2) / window);
  endfunction

  // Triangle correlation at offset x, as arms E, P, L in I and Q
  task automatic cal_arms(input real amp, input real delay_chip, input real phase,
                          output real arm[6]);
    real offset[3];
    offset[0] = delay_chip + CAL_SPACING / 2.0;
    offset[1] = delay_chip;
    offset[2] = delay_chip - CAL_SPACING / 2.0;
    for (int a = 0; a < 3; a++) begin
      arm[2*a]   = amp * triangle(offset[a]) * $cos(2.0 * PI * phase);
      arm[2*a+1] = amp * triangle(offset[a]) * $sin(2.0 * PI * phase);
    end
  endtask

  task automatic cal_dump(input int ch, input int k, input real amp, input real sigma,
                          output corr_acc_t acc);
    real arm[6];
    real total[6];
    real z0;
    real z1;
    real z2;
    int band;
    real a;
    real b;
    band = ch / CAL_SLOTS;
    cal_arms(amp, cal_delay[ch] / CHIP_NS, cal_phase[ch], arm);
    foreach (total[n]) total[n] = arm[n];

    // Cross terms of the other slots of the band
    for (int j = band * CAL_SLOTS; j < (band + 1) * CAL_SLOTS; j++) begin
      if (j == ch) continue;
      for (int n = 0; n < 6; n++) total[n] += cal_turn(ch, j, k) * cal_cross[ch][j][n];
    end

    // Correlated E, P and L noise of the spacing
    a = $sqrt(1.0 - CAL_SPACING / 2.0);
    b = $sqrt(CAL_SPACING / 2.0);
    for (int c = 0; c < 2; c++) begin
      z0 = gauss();
      z1 = gauss();
      z2 = gauss();
      total[c] += sigma * (a * z0 + b * z1);
      total[2+c] += sigma * (a * z0 + b * z2);
      total[4+c] += sigma * (a * z0 - b * z1);
    end

    acc = '0;
    acc.e_i = to_acc(total[0]);
    acc.e_q = to_acc(total[1]);
    acc.p_i = to_acc(total[2]);
    acc.p_q = to_acc(total[3]);
    acc.l_i = to_acc(total[4]);
    acc.l_q = to_acc(total[5]);
    acc.h_i = to_acc(total[2] / 2.0);
    acc.h_q = to_acc(total[3] / 2.0);
    acc.n_i = to_acc(sigma * gauss());
    acc.n_q = to_acc(sigma * gauss());
  endtask

  // Read through a signed argument, because Verilator took the packed struct member as unsigned
  function automatic real acc_real(input logic signed [ACC_W-1:0] value);
    return $itor(value);
  endfunction

  function automatic real wrap_cycle(input real value);
    return value - $floor(value + 0.5);
  endfunction

  // One run: start every channel, send dumps until every window has closed, check the solves
  task automatic cal_case(input string name, input real cn0, input logic noisy,
                          input real c1[2][CAL_SLOTS], input real c3[2][CAL_SLOTS]);
    int window_code[NUM_BANDS];
    int first_k[NUM_BANDS];
    int last_k;
    real amp;
    real sigma;
    event_t event_in;
    corr_acc_t acc;
    gen_t ch_gen[CAL_CHANNELS];
    int ideal_count;
    real magnitude_e;
    real magnitude_l;
    real ratio;
    real expect_chip;
    real got_chip;
    real error_ns;
    real truth_error_ns;
    real max_formula_lsb;
    real max_truth_ns;
    real sum_sq_ns;
    real phase_error;
    real max_phase;
    int code;
    int carrier;

    amp   = $sqrt(2.0 * SIGMA_SAMPLE * SIGMA_SAMPLE * (10.0 ** (cn0 / 10.0)) / fs) * epoch_samples;
    sigma = noisy ? SIGMA_SAMPLE * $sqrt(1.0 * epoch_samples) : 0.0;

    for (int band = 0; band < NUM_BANDS; band++) begin
      window_code[band] = $urandom_range(15);
      cal_window[band] = 10 * (window_code[band] + 1);
      cal_first_slot[band] = (band == 0) ? -7 : -6 + 2 * $urandom_range(1);
      cal_epoch0[band] <= 4'(window_code[band]);
      cal_first_odd[band] <= (cal_first_slot[band] % 2 != 0);
      for (int slot = 0; slot < CAL_SLOTS; slot++) begin
        cal_c1[band][slot] <= coefficient(c1[band][slot]);
        cal_c3[band][slot] <= coefficient(c3[band][slot]);
      end
      // The window takes the first EW whole epochs, dumps 2 to EW + 1
      first_k[band] = 2;
    end
    last_k = 0;
    foreach (first_k[band]) begin
      if (first_k[band] + cal_window[band] - 1 > last_k) last_k = first_k[band] + cal_window[band] - 1;
    end

    for (int ch = 0; ch < CAL_CHANNELS; ch++) begin
      cal_delay[ch] = -25.0 + $urandom_range(50000) / 1000.0;
      cal_phase[ch] = $urandom_range(99999) / 100000.0;
      cal_result_count[ch] = 0;
      for (int n = 0; n < 6; n++) cal_sum[ch][n] = 0.0;
      for (int j = 0; j < CAL_CHANNELS; j++) begin
        for (int n = 0; n < 6; n++) begin
          cal_cross[ch][j][n] = 0.02 * amp * ($urandom_range(2000) / 1000.0 - 1.0);
        end
      end
    end
    @(posedge clk);

    // Starts
    cal_dump_k = 0;
    for (int ch = 0; ch < CAL_CHANNELS; ch++) begin
      gen = gen + 1;
      ch_gen[ch] = gen;
      event_in = '0;
      event_in.kind = EV_START;
      event_in.ch = ch_t'(ch);
      event_in.gen = gen;
      event_in.band = BAND_W'(ch / CAL_SLOTS);
      event_in.slot = slot_idx_t'(ch % CAL_SLOTS);
      event_in.mode = MODE_CAL;
      event_in.sample = sidx_t'(1000);
      send_event(event_in, 1'b0);
    end

    // Dumps, channel by channel within each epoch
    for (int k = 1; k <= last_k + 2; k++) begin
      cal_dump_k = k;
      for (int ch = 0; ch < CAL_CHANNELS; ch++) begin
        cal_dump(ch, k, amp, sigma, acc);
        if (k >= first_k[ch/CAL_SLOTS] && k < first_k[ch/CAL_SLOTS] + cal_window[ch/CAL_SLOTS]) begin
          cal_sum[ch][0] += acc_real(acc.e_i);
          cal_sum[ch][1] += acc_real(acc.e_q);
          cal_sum[ch][2] += acc_real(acc.p_i);
          cal_sum[ch][3] += acc_real(acc.p_q);
          cal_sum[ch][4] += acc_real(acc.l_i);
          cal_sum[ch][5] += acc_real(acc.l_q);
        end
        event_in = '0;
        event_in.kind = EV_DUMP;
        event_in.ch = ch_t'(ch);
        event_in.gen = ch_gen[ch];
        event_in.band = BAND_W'(ch / CAL_SLOTS);
        event_in.slot = slot_idx_t'(ch % CAL_SLOTS);
        event_in.sample = sidx_t'(1000 + k * epoch_samples);
        event_in.epoch = 32'(k);
        event_in.apply_block = block_t'((1000 + k * epoch_samples) / 256 + 1 + UPDATE_DELAY);
        event_in.payload = acc;
        send_event(event_in, 1'b0);
        if (last_ann.state != TRK_CAL) fail("calibration dump not annotated as calibration");
      end
    end

    // Channel state words through the register port: calibration on a
    // calibration channel, and 0 on a channel that never started
    begin
      logic [31:0] state_word;
      reg_read(WIN_LOOP + REG_LOOP_CH0 + 16'(8 * (CAL_CHANNELS - 1)), state_word);
      if (state_word[1:0] != 2'd3) fail($sformatf("calibration channel state word %h", state_word));
      if (NUM_CHANNELS > CAL_CHANNELS) begin
        reg_read(WIN_LOOP + REG_LOOP_CH0 + 16'(8 * CAL_CHANNELS), state_word);
        if (state_word != '0) fail($sformatf("state word %h of a channel never started", state_word));
      end
    end

    // Solves
    max_formula_lsb = 0.0;
    max_truth_ns = 0.0;
    sum_sq_ns = 0.0;
    ideal_count = 0;
    max_phase = 0.0;
    for (int ch = 0; ch < CAL_CHANNELS; ch++) begin
      if (cal_result_count[ch] != 1) begin
        fail($sformatf("channel %0d gave %0d calibration results", ch, cal_result_count[ch]));
        continue;
      end
      if (cal_result_k[ch] != first_k[ch/CAL_SLOTS] + cal_window[ch/CAL_SLOTS] - 1) begin
        fail($sformatf(
             "channel %0d solved at dump %0d, window ends at %0d",
             ch,
             cal_result_k[ch],
             first_k[ch/CAL_SLOTS] + cal_window[ch/CAL_SLOTS] - 1
             ));
      end
      if (int'(cal_results[ch].slot) != ch % CAL_SLOTS || int'(cal_results[ch].band) != ch / CAL_SLOTS)
        fail($sformatf(
             "channel %0d result carries slot %0d band %0d",
             ch,
             cal_results[ch].slot,
             cal_results[ch].band
             ));
      magnitude_e = $sqrt(cal_sum[ch][0] ** 2 + cal_sum[ch][1] ** 2);
      magnitude_l = $sqrt(cal_sum[ch][4] ** 2 + cal_sum[ch][5] ** 2);
      ratio = (magnitude_e - magnitude_l) / (magnitude_e + magnitude_l);
      expect_chip = c1[ch/CAL_SLOTS][ch%CAL_SLOTS] * ratio +
          c3[ch/CAL_SLOTS][ch%CAL_SLOTS] * ratio ** 3;
      code = int'($signed(cal_results[ch].code_bias));
      carrier = int'($signed(cal_results[ch].carr_bias));
      got_chip = code / 65536.0;
      error_ns = (got_chip - expect_chip) * 65536.0;
      if (error_ns < 0.0) error_ns = -error_ns;
      if (error_ns > max_formula_lsb) max_formula_lsb = error_ns;
      if (error_ns > 2.0) begin
        fail($sformatf(
             "channel %0d code offset %0d, curve gives %0.2f (2^-16 chip)",
             ch,
             code,
             expect_chip * 65536.0
             ));
      end
      phase_error = wrap_cycle(carrier / 65536.0 - cal_phase[ch]);
      if (phase_error < 0.0) phase_error = -phase_error;
      if (phase_error > max_phase) max_phase = phase_error;
      if (phase_error > (noisy ? 0.002 : 4.0 / 65536.0)) begin
        fail($sformatf(
             "channel %0d carrier phase %0d, truth %0.5f cycle", ch, carrier, cal_phase[ch]));
      end
      // Against the delay itself, only where the curve is the ideal triangle's
      if (c3[ch/CAL_SLOTS][ch%CAL_SLOTS] == 0.0 &&
          c1[ch/CAL_SLOTS][ch%CAL_SLOTS] == -(2.0 - CAL_SPACING) / 2.0) begin
        truth_error_ns = got_chip * CHIP_NS - cal_delay[ch];
        sum_sq_ns += truth_error_ns ** 2;
        ideal_count++;
        if (truth_error_ns < 0.0) truth_error_ns = -truth_error_ns;
        if (truth_error_ns > max_truth_ns) max_truth_ns = truth_error_ns;
        if (truth_error_ns > 1.0) begin
          fail(
              $sformatf(
              "channel %0d delay %0.3f ns solved as %0.3f ns", ch, cal_delay[ch], got_chip * CHIP_NS
              ));
        end
      end
    end
    if (ideal_count > 0) begin
      $display(
          "CAL %s: max curve deviation %0.2f (2^-16 chip), delay error max %0.3f ns, rms %0.3f ns over %0d ideal-curve slots, max phase error %0.6f cycle",
          name, max_formula_lsb, max_truth_ns, $sqrt(sum_sq_ns / ideal_count), ideal_count,
          max_phase);
    end else begin
      $display("CAL %s: max curve deviation %0.2f (2^-16 chip), max phase error %0.6f cycle", name,
               max_formula_lsb, max_phase);
    end

    for (int ch = 0; ch < CAL_CHANNELS; ch++) begin
      event_in = '0;
      event_in.kind = EV_STOP;
      event_in.ch = ch_t'(ch);
      event_in.gen = ch_gen[ch];
      event_in.reason = STOP_CAL_DONE;
      event_in.sample = sidx_t'(1000 + (last_k + 3) * epoch_samples);
      send_event(event_in, 1'b0);
    end
  endtask

  function automatic cal_coef_t coefficient(input real value);
    return CAL_COEF_W'($rtoi(value * 65536.0 + ((value < 0.0) ? -0.5 : 0.5)));
  endfunction

  task automatic test_cal();
    real ideal_c1[2][CAL_SLOTS];
    real ideal_c3[2][CAL_SLOTS];
    real given_c1[2][CAL_SLOTS];
    real given_c3[2][CAL_SLOTS];
    real slot_c1[2][CAL_SLOTS];
    real slot_c3[2][CAL_SLOTS];
    real from_centre;

    for (int band = 0; band < 2; band++) begin
      for (int slot = 0; slot < CAL_SLOTS; slot++) begin
        ideal_c1[band][slot] = -(2.0 - CAL_SPACING) / 2.0;
        ideal_c3[band][slot] = 0.0;
        given_c1[band][slot] = -1.048;
        given_c3[band][slot] = 256.0;

        // Slopes from -1.10 in the centre to -0.79 at the edges, every slot its own,
        // and an ideal slot every fourth one for the check against the delay
        from_centre = (slot > 6) ? (slot - 6.5) / 6.5 : (6.5 - slot) / 6.5;
        if ((slot + band) % 4 == 0) begin
          slot_c1[band][slot] = -(2.0 - CAL_SPACING) / 2.0;
          slot_c3[band][slot] = 0.0;
        end else begin
          slot_c1[band][slot] = -1.10 + 0.31 * from_centre + 0.013 * band + 0.002 * slot;
          slot_c3[band][slot] = 64.0 + 40.0 * slot - 96.0 * band;
        end
      end
    end

    cal_case("ideal curve, noise free", 80.0, 1'b0, ideal_c1, ideal_c3);
    cal_case("ideal curve, 80 dB-Hz", 80.0, 1'b1, ideal_c1, ideal_c3);
    cal_case("fitted curve, noise free", 80.0, 1'b0, given_c1, given_c3);
    cal_case("fitted curve, 80 dB-Hz", 80.0, 1'b1, given_c1, given_c3);
    cal_case("a curve per slot, noise free", 80.0, 1'b0, slot_c1, slot_c3);
    cal_case("a curve per slot, 80 dB-Hz", 80.0, 1'b1, slot_c1, slot_c3);
  endtask

  string test_name;
  int seconds;
  int seed;
  int trials;
  int fs_mhz;

  initial begin
    ev_valid = 1'b0;
    ev = '0;
    profile_in_use = '0;
    sym_valid = 1'b0;
    sym = '0;
    cal_active = '0;
    cal_first_odd = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      cal_start[b]  = '0;
      cal_end[b]    = '0;
      cal_epoch0[b] = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        cal_c1[b][slot] = '0;
        cal_c3[b][slot] = '0;
      end
    end
    gen = '0;
    coasted_seen = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($test$plusargs("debug")) debug = 1'b1;
    if (!$value$plusargs("seconds=%d", seconds)) seconds = 8;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("fs_mhz=%d", fs_mhz)) begin
      fs = fs_mhz * 1.0e6;
      epoch_samples = fs_mhz * 1000;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "smoke": begin
        cycle_limit = 6000000;
        test_registers();
        test_pull_in(250.0);
        test_coast_and_switch();
        test_blank_coast();
        test_lost();
        test_switch_wait();
        test_cal_intervals();
      end
      "pullin": begin
        cycle_limit = 4000000;
        test_pull_in(250.0);
        test_pull_in(400.0);
        test_data_edges();
        test_unlock(1);
      end
      "pullin_acq": begin
        if (!$value$plusargs("trials=%d", trials)) trials = 100;
        void'($value$plusargs("cn0=%f", pullin_cn0));
        void'($value$plusargs("pll_bn=%f", pullin_pll_bn));
        void'($value$plusargs("fll_bn=%f", pullin_fll_bn));
        void'($value$plusargs("dll_bn=%f", pullin_dll_bn));
        void'($value$plusargs("order=%d", pullin_order));
        void'($value$plusargs("min_percent=%d", min_percent));
        if ($test$plusargs("switch")) switch_model = 1'b1;
        cycle_limit = 64'(trials) * (PULLIN_LIMIT_MS + PULLIN_HOLD_MS + PULLIN_SWITCH_MS + 10) *
            CYCLES_PER_EPOCH;
        test_pull_in_acq(trials);
      end
      "unlock": begin
        if (!$value$plusargs("steps=%d", trials)) trials = 100;
        cycle_limit = 64'(trials) * 4600 * CYCLES_PER_EPOCH;
        test_unlock(trials);
      end
      "false_lock": begin
        cycle_limit = 64'(seconds + 2) * 1000 * CYCLES_PER_EPOCH * 2;
        test_false_lock(seconds);
      end
      "cn0": begin
        cycle_limit = 8000000;
        test_cn0();
      end
      "jitter": begin
        cycle_limit = 64'(4 * (seconds + 7)) * 1000 * CYCLES_PER_EPOCH;
        test_jitter(seconds);
      end
      "blank_burst": begin
        void'($value$plusargs("train_ms=%d", burst_train_ms));
        void'($value$plusargs("dense_ms=%d", burst_dense_ms));
        cycle_limit = 64'(2 * (5000 + 4 * BURST_AFTER_MS + 10 + burst_train_ms + burst_dense_ms)) *
            CYCLES_PER_EPOCH;
        burst_case(40.0);
        burst_case(35.0);
      end
      "cal": begin
        cycle_limit = 4000000;
        test_cal();
      end
      "intervals": begin
        test_cal_intervals();
      end
      default: fail({"unknown test ", test_name});
    endcase

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

  // Calibration results. This process stays after the others so that their random streams keep
  // their seeds.
  always @(posedge clk) begin
    if (rst_n && cal_valid) begin
      if (int'(cal_result.ch) >= CAL_CHANNELS) begin
        fail($sformatf("calibration result for channel %0d", cal_result.ch));
      end else begin
        cal_results[cal_result.ch]  = cal_result;
        cal_result_k[cal_result.ch] = cal_dump_k;
        cal_result_count[cal_result.ch]++;
      end
    end
  end

endmodule
