// Calibration loopback: DAC samples of a band back into its ADC, with per-slot delays and noise

class jsh_cal_truth;
  real rate_hz;
  int width;
  real cn0_dbhz;
  // Run settings that the curves were fitted for
  int half_spacing = 0;
  int count = 0;
  int epochs = 0;
  int c1[NUM_SLOTS];
  int c3[NUM_SLOTS];
  real fit_error_ns[NUM_SLOTS];
  bit has_curve[NUM_SLOTS];
  int half_length = 0;
  real delay_ns[NUM_SLOTS];
  real code_truth[NUM_SLOTS];
  real carr_truth[NUM_SLOTS];
  real expected_ns[NUM_SLOTS];
  real spread_ns[NUM_SLOTS];
  real expected_cycles[NUM_SLOTS];
  real taps[NUM_SLOTS][$];

  function real worst_fit_ns();
    real worst = 0.0;
    foreach (fit_error_ns[i]) if (fit_error_ns[i] > worst) worst = fit_error_ns[i];
    return worst;
  endfunction

  function bit load(string path);
    int file;
    int count;
    int slot;
    int tap_count;
    real value;
    string key;
    string line;
    string rate_text;
    string cn0_text;
    int seed;
    int band;
    int filter_half;
    file = $fopen(path, "r");
    if (file == 0) begin
      jsh_check::fail($sformatf("cannot open the calibration truth %s", path));
      return 0;
    end
    while (!$feof(file)) begin
      count = $fscanf(file, "%s", key);
      if (count != 1) break;
      if (key == "#") begin
        void'($fgets(line, file));
        void'($sscanf(line, " cal_truth.py --seed %d --band %d --rate %s --width %d --cn0 %s --half-spacing %d --half-length %d --count %d --window %d",
                      seed, band, rate_text, width, cn0_text, half_spacing, filter_half, this.count,
                      epochs));
      end else if (key == "front") begin
        count = $fscanf(file, "%f %d %f", rate_hz, width, cn0_dbhz);
      end else if (key == "curve") begin
        count = $fscanf(file, "%d", slot);
        if (count != 1 || slot < 0 || slot >= NUM_SLOTS) break;
        count += $fscanf(file, "%d %d %f", c1[slot], c3[slot], fit_error_ns[slot]);
        if (count != 4) break;
        has_curve[slot] = 1;
      end else if (key == "taps") begin
        count = $fscanf(file, "%d", tap_count);
        half_length = (tap_count - 1) / 2;
      end else if (key == "slot") begin
        count = $fscanf(file, "%d", slot);
        count += $fscanf(file, "%f %f %f %f %f %f", delay_ns[slot], code_truth[slot],
                         carr_truth[slot], expected_ns[slot], spread_ns[slot],
                         expected_cycles[slot]);
        if (count != 7) break;
        taps[slot].delete();
        repeat (tap_count) begin
          void'($fscanf(file, "%f", value));
          taps[slot].push_back(value);
        end
      end else begin
        jsh_check::fail($sformatf("calibration truth %s: unknown line %s", path, key));
        break;
      end
    end
    $fclose(file);
    if (half_spacing == 0 || this.count == 0 || epochs == 0) begin
      jsh_check::fail($sformatf("calibration truth %s lacks the spacing, count or window", path));
      return 0;
    end
    foreach (has_curve[i]) begin
      if (!has_curve[i]) begin
        jsh_check::fail($sformatf("calibration truth %s lacks the curve of slot %0d", path, i));
        return 0;
      end
    end
    foreach (taps[i]) begin
      if (taps[i].size() != 2 * half_length + 1 || half_length == 0) begin
        jsh_check::fail($sformatf("calibration truth %s lacks the taps of slot %0d", path, i));
        return 0;
      end
    end
    return 1;
  endfunction
endclass

class jsh_cal_loopback;
  localparam int DEPTH = 1024;

  int band;
  jsh_ref_model model;
  jsh_cal_truth truth;
  int latency;
  real gain;

  // Generator words of the run
  jsh_cal_config setup;

  // Run seen at the DAC; index_offset takes out samples that an ADC reset flushed
  longint index_offset = 0;
  bit running = 0;
  bit started = 0;
  longint unsigned s0;
  longint unsigned k_next;
  longint last_k = -1;
  longint unsigned s0_seen[$];
  longint unsigned s1_seen[$];
  // Test signal sent, S1 - S0 summed over the runs
  longint unsigned sent = 0;
  int dac_errors = 0;
  longint unsigned dac_samples = 0;
  longint unsigned outputs = 0;

  // DAC and slot parts of the newest generator samples
  int dac_i[DEPTH];
  int dac_q[DEPTH];
  int part_i[DEPTH][NUM_SLOTS];
  int part_q[DEPTH][NUM_SLOTS];

  function new(int band, jsh_cal_truth truth, int latency, real rate_hz, real cn0_dbhz);
    this.band = band;
    this.truth = truth;
    this.latency = latency;
    gain = $sqrt(2.0 * (10.0 ** (cn0_dbhz / 10.0)) / rate_hz) / real'(jsh_cal_math::AMPLITUDE);
    if (latency <= truth.half_length)
      jsh_check::fail($sformatf("loopback latency %0d must exceed the filter's half length %0d",
                                latency, truth.half_length));
  endfunction

  // Noise sigma of one component with the slots of one batch present, against a noise sigma
  // of one
  function real level(int count);
    real amplitude = gain * real'(jsh_cal_math::AMPLITUDE);
    return $sqrt(1.0 + real'(count) * amplitude * amplitude / 2.0);
  endfunction

  function void set_slot_table(jsh_cal_config setup);
    this.setup = setup;
  endfunction

  // The generator stops at once in an ADC reset and gives no last marker
  function void adc_reset();
    if (!running) return;
    running = 0;
    last_k = longint'(k_next) - 1;
    if (last_k > 0) sent += longint'(last_k);
  endfunction

  // DAC value held while the ADC sample with this index was taken
  function void observe(longint unsigned index, int value_i, int value_q);
    longint unsigned k;
    int want_i;
    int want_q;
    int slot_i;
    int slot_q;
    int at;

    if (!running) begin
      if (value_i == 0 && value_q == 0) return;
      running = 1;
      started = 1;
      s0 = index;
      k_next = 0;
      last_k = -1;
      s0_seen.push_back(index);
      if (model != null) model.cal_marker(band, index, 0);
    end
    k = k_next;
    want_i = 0;
    want_q = 0;
    at = int'(k % DEPTH);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      jsh_cal_math::slot_sample(i, setup, k, slot_i, slot_q);
      part_i[at][i] = slot_i;
      part_q[at][i] = slot_q;
      want_i += slot_i;
      want_q += slot_q;
    end

    // Back at 0 where the signal is not, or past the run's last sample: the previous sample
    // was the last
    if (value_i == 0 && value_q == 0 && (want_i != 0 || want_q != 0 || k > setup.kend)) begin
      running = 0;
      last_k = longint'(k) - 1;
      if (last_k > 0) sent += longint'(last_k);
      s1_seen.push_back(index - 1);
      if (model != null) model.cal_marker(band, index - 1, 1);
      return;
    end
    if (value_i != want_i || value_q != want_q) begin
      dac_errors++;
      if (dac_errors <= 5)
        jsh_check::fail($sformatf(
                        "band %0d DAC sample %0d is (%0d, %0d), expected (%0d, %0d)",
                        band,
                        k,
                        value_i,
                        value_q,
                        want_i,
                        want_q
                        ));
    end
    dac_i[at] = value_i;
    dac_q[at] = value_q;
    dac_samples++;
    k_next = k + 1;
  endfunction

  function bit in_run(longint m);
    if (m < 0 || m >= longint'(k_next)) return 0;
    return last_k < 0 || m <= last_k;
  endfunction

  // Loopback part of the ADC sample with this index, in units of the noise sigma
  function void add(longint unsigned index, inout real x_i, inout real x_q);
    longint m;
    longint source;
    int at;
    real y_i;
    real y_q;
    real tap;

    if (!started) return;
    m = longint'(index) - longint'(s0) - longint'(latency);
    if (m < -truth.half_length) return;
    if (last_k >= 0 && m > last_k + truth.half_length) return;
    if (running && m + truth.half_length >= longint'(k_next)) begin
      jsh_check::fail($sformatf("band %0d loopback needs DAC sample %0d before it was seen", band,
                                m + truth.half_length));
      return;
    end

    y_i = 0.0;
    y_q = 0.0;
    if (in_run(m)) begin
      at = int'(m % DEPTH);
      y_i = real'(dac_i[at]);
      y_q = real'(dac_q[at]);
    end

    // Each slot through its own delay filter in place of the plain DAC part
    for (int j = -truth.half_length; j <= truth.half_length; j++) begin
      source = m - j;
      if (!in_run(source)) continue;
      at = int'(source % DEPTH);
      for (int i = 0; i < NUM_SLOTS; i++) begin
        tap = truth.taps[i][j+truth.half_length];
        if (j == 0) tap -= 1.0;
        y_i += tap * real'(part_i[at][i]);
        y_q += tap * real'(part_q[at][i]);
      end
    end
    x_i += gain * y_i;
    x_q += gain * y_q;
    outputs++;
  endfunction
endclass
