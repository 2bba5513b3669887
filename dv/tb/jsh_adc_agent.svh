// ADC sample synthesis and the monitor that feeds the model

class jsh_adc_driver;
  virtual jsh_adc_if vif;
  int band;
  jsh_band_cfg cfg;
  jsh_sat sats[$];
  bit enable = 0;
  longint unsigned driven = 0;

  // Synthesis state per satellite
  real amplitude[$];
  real carr_phase[$];
  real code_phase[$];
  int epochs[$];
  int code_sign[CODE_LEN];
  real cos_table[1024];
  real sin_table[1024];
  real step;

  // CW tones: amplitude against a noise sigma of one, and frequency in cycles per sample
  real tone_amplitude[$];
  real tone_rate[$];
  real tone_phase[$];

  jsh_pulse_train trains[$];
  jsh_pulse_list pulse_list;

  function new(virtual jsh_adc_if vif, int band, jsh_band_cfg cfg);
    this.vif  = vif;
    this.band = band;
    this.cfg  = cfg;
    for (int k = 0; k < 1024; k++) begin
      cos_table[k] = $cos(2.0 * 3.14159265358979323846 * real'(k) / 1024.0);
      sin_table[k] = $sin(2.0 * 3.14159265358979323846 * real'(k) / 1024.0);
    end
    for (int k = 0; k < CODE_LEN; k++) code_sign[k] = jsh_math::ranging_chip(k);
  endfunction

  function void add_sat(jsh_sat sat);
    sats.push_back(sat);
    amplitude.push_back($sqrt(2.0 * (10.0 ** (sat.cn0_dbhz / 10.0)) / cfg.rate_hz));
    carr_phase.push_back(sat.carrier_cycles);
    code_phase.push_back(sat.code_chips);
    epochs.push_back(0);
  endfunction

  // A CW tone of a power in dB over the noise power per sample, at a frequency of the band
  function void add_tone(real hz, real db);
    tone_amplitude.push_back($sqrt(2.0 * (10.0 ** (db / 10.0))));
    tone_rate.push_back(hz / cfg.rate_hz);
    tone_phase.push_back(real'($urandom_range(999)) / 1000.0);
  endfunction

  // Pulse times of a train count from a sample of the band, by default the next one driven
  function void add_pulses(jsh_pulse_train train, longint origin = -1);
    train.prepare(cfg.rate_hz, (origin < 0) ? driven : longint'(origin));
    trains.push_back(train);
  endfunction

  function void remove_pulses();
    trains.delete();
  endfunction

  function void remove_tones();
    tone_amplitude.delete();
    tone_rate.delete();
    tone_phase.delete();
  endfunction

  // Quantizer step against a noise sigma of one
  function void set_step();
    case (cfg.width)
      1: step = 1.0;
      2: step = 1.0;
      3: step = 0.5;
      default: step = 0.28;
    endcase
    step = step * cfg.quantizer_scale;
  endfunction

  function real slot_if(int slot);
    return jsh_frontend::slot_if(band, slot) + cfg.if_offset_hz;
  endfunction

  // Truth at a future sample, in closed form
  function real doppler_at(jsh_sat sat, longint unsigned sample);
    return sat.doppler_hz + sat.rate_hz_s * real'(sample) / cfg.rate_hz;
  endfunction

  function real code_at(jsh_sat sat, longint unsigned sample);
    real n;
    real chips;
    n = real'(sample);
    chips = sat.code_chips + 511.0e3 / cfg.rate_hz *
        (n + (sat.doppler_hz * n + sat.rate_hz_s * n * (n - 1.0) / (2.0 * cfg.rate_hz)) /
         jsh_frontend::slot_rf(band, sat.slot));
    return chips - 511.0 * $floor(chips / 511.0);
  endfunction

  function real carrier_at(jsh_sat sat, longint unsigned sample);
    real n;
    n = real'(sample);
    return jsh_frontend::wrap_unit(
        sat.carrier_cycles + (slot_if(sat.slot) + sat.doppler_hz) * n /
                                   cfg.rate_hz + sat.rate_hz_s * n * (n - 1.0) /
                                   (2.0 * cfg.rate_hz * cfg.rate_hz)
    );
  endfunction

  function int quantize(real x);
    int level;
    int top;
    top   = 1 << (cfg.width - 1);
    level = int'($floor(x / step));
    if (level > top - 1) level = top - 1;
    if (level < -top) level = -top;
    return level;
  endfunction

  // Raw code of a quantizer level in the band's encoding
  function bit [ADC_W-1:0] encode(int level);
    bit [ADC_W-1:0] raw;
    int n;
    n = cfg.width;
    case (cfg.encoding)
      0: raw = (level >= 0) ? 4'(level) : 4'((1 << (n - 1)) | (-level - 1));
      1: raw = 4'(level) & 4'((1 << n) - 1);
      default: raw = 4'(level + (1 << (n - 1)));
    endcase
    if (cfg.junk_high_bits) raw = raw | (4'($urandom()) & ~4'((1 << n) - 1));
    return raw;
  endfunction

  function void next_sample(output bit [ADC_W-1:0] raw_i, output bit [ADC_W-1:0] raw_q);
    real x_i;
    real x_q;
    real u1;
    real u2;
    real radius;
    real t;
    real doppler;
    real value;
    int  index;

    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    x_i = radius * $cos(2.0 * 3.14159265358979323846 * u2);
    x_q = radius * $sin(2.0 * 3.14159265358979323846 * u2);

    foreach (tone_amplitude[k]) begin
      x_i += tone_amplitude[k] * $cos(2.0 * 3.14159265358979323846 * tone_phase[k]);
      x_q += tone_amplitude[k] * $sin(2.0 * 3.14159265358979323846 * tone_phase[k]);
      tone_phase[k] += tone_rate[k];
      tone_phase[k] -= $floor(tone_phase[k]);
    end

    foreach (trains[k]) trains[k].add(driven, x_i, x_q);
    if (pulse_list != null) pulse_list.add(driven, x_i, x_q);

    t = real'(driven) / cfg.rate_hz;
    foreach (sats[k]) begin
      index = int'($floor(carr_phase[k] * 1024.0)) & 1023;
      value = amplitude[k] * code_sign[int'($floor(code_phase[k]))] *
          sats[k].symbol((sats[k].epoch_in_symbol + epochs[k]) / 10);
      x_i += value * cos_table[index];
      x_q += value * sin_table[index];

      doppler = sats[k].doppler_hz + sats[k].rate_hz_s * t;
      carr_phase[k] += (slot_if(sats[k].slot) + doppler) / cfg.rate_hz;
      carr_phase[k] -= $floor(carr_phase[k]);
      code_phase[k] += 511.0e3 / cfg.rate_hz * (1.0 + doppler / jsh_frontend::slot_rf(
          band, sats[k].slot
      ));
      if (code_phase[k] >= 511.0) begin
        code_phase[k] -= 511.0;
        epochs[k]++;
      end
    end

    if (cfg.loopback != null) begin
      if (vif.valid === 1'b1 && driven > 0)
        cfg.loopback.observe(driven - 1 - cfg.loopback.index_offset, int'($signed(vif.dac_i)),
                             int'($signed(vif.dac_q)));
      cfg.loopback.add(driven - cfg.loopback.index_offset, x_i, x_q);
    end

    raw_i = encode(quantize(x_i));
    raw_q = encode(quantize(x_q));
  endfunction

  task run();
    bit [ADC_W-1:0] raw_i;
    bit [ADC_W-1:0] raw_q;
    bit reset_seen;
    set_step();
    vif.valid  <= 0;
    vif.data_i <= '0;
    vif.data_q <= '0;
    reset_seen = 1;
    forever begin
      @(posedge vif.clk);
      // The ADC side takes nothing in reset or in the cycle after it
      if (enable && vif.rst_n === 1'b1 && !reset_seen) begin
        if (cfg.synthesize) begin
          next_sample(raw_i, raw_q);
        end else begin
          raw_i = 4'($urandom());
          raw_q = 4'($urandom());
        end
        vif.valid  <= 1;
        vif.data_i <= raw_i;
        vif.data_q <= raw_q;
        driven++;
      end else begin
        vif.valid <= 0;
      end
      reset_seen = (vif.rst_n !== 1'b1);
    end
  endtask
endclass

class jsh_adc_monitor;
  virtual jsh_adc_if vif;
  int band;
  jsh_ref_model model;
  // Cleared while a sample could still be dropped uncounted by a core reset
  bit accepting = 0;
  longint unsigned count = 0;

  function new(virtual jsh_adc_if vif, int band, jsh_ref_model model);
    this.vif   = vif;
    this.band  = band;
    this.model = model;
  endfunction

  task run();
    bit reset_before;
    reset_before = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.valid === 1'b1 && vif.rst_n === 1'b1 && !reset_before) begin
        if (!accepting) begin
          jsh_check::fail($sformatf("band %0d sample driven while the core side may drop it", band
                          ));
        end else begin
          model.add_sample(band, vif.data_i, vif.data_q);
          count++;
        end
      end
      if (vif.rst_n !== 1'b1 && !reset_before) model.bands[band].adc_reset_seen();
      reset_before = (vif.rst_n !== 1'b1);
    end
  endtask
endclass
