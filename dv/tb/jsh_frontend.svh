// Radio plan of the two bands and the NCO words that follow from it

class jsh_frontend;
  static function real rf_base(int band);
    return (band == 0) ? 1602.0e6 : 1246.0e6;
  endfunction

  static function real rf_spacing(int band);
    return (band == 0) ? 0.5625e6 : 0.4375e6;
  endfunction

  // Slot numbers -7 to +6 sit symmetric about zero IF with slot 0 half a spacing up
  static function real if_base(int band);
    return rf_spacing(band) / 2.0;
  endfunction

  static function real slot_if(int band, int slot);
    return if_base(band) + real'(slot) * rf_spacing(band);
  endfunction

  static function real slot_rf(int band, int slot);
    return rf_base(band) + real'(slot) * rf_spacing(band);
  endfunction

  // Cycles per sample times 2^scale, rounded, modulo 2^32
  static function bit [31:0] word(real per_sample, int scale = 32);
    real scaled;
    longint whole;
    scaled = per_sample * (2.0 ** scale);
    whole  = longint'($floor(scaled + 0.5));
    return whole[31:0];
  endfunction

  static function real wrap_unit(real x);
    return x - $floor(x);
  endfunction
endclass

// A train of pulses on one band: each pulse a carrier burst of random phase, the starts a period
// apart with a uniform jitter. A power over the noise far above the ADC range saturates it.
class jsh_pulse_train;
  int band;
  real width_us;
  real period_us;
  real power_db;
  real jitter_us;
  real first_us;
  real offset_hz;

  real amplitude;
  real rate;
  real phase;
  real samples_per_us;
  longint unsigned start;
  longint unsigned stop;
  longint unsigned pulses = 0;
  longint unsigned pulse_samples = 0;

  function new(int band = 0, real width_us = 2.0, real period_us = 50.0, real power_db = 30.0,
               real jitter_us = 0.0, real first_us = 0.0, real offset_hz = 0.0);
    this.band = band;
    this.width_us = width_us;
    this.period_us = period_us;
    this.power_db = power_db;
    this.jitter_us = jitter_us;
    this.first_us = first_us;
    this.offset_hz = offset_hz;
  endfunction

  // Pulse times count from the sample origin of a band running at rate_hz
  function void prepare(real rate_hz, longint unsigned origin);
    amplitude = $sqrt(2.0 * (10.0 ** (power_db / 10.0)));
    rate = offset_hz / rate_hz;
    samples_per_us = rate_hz * 1.0e-6;
    start = origin + longint'(first_us * samples_per_us);
    stop = start + longint'(width_us * samples_per_us);
    phase = real'($urandom_range(999)) / 1000.0;
  endfunction

  function void next_pulse();
    real jitter;
    jitter = jitter_us * (2.0 * real'($urandom_range(1000)) / 1000.0 - 1.0);
    start += longint'((period_us + jitter) * samples_per_us);
    stop = start + longint'(width_us * samples_per_us);
    phase = real'($urandom_range(999)) / 1000.0;
  endfunction

  function void add(longint unsigned n, inout real x_i, inout real x_q);
    if (n >= stop) begin
      pulses++;
      next_pulse();
    end
    if (n < start) return;
    x_i += amplitude * $cos(2.0 * 3.14159265358979323846 * phase);
    x_q += amplitude * $sin(2.0 * 3.14159265358979323846 * phase);
    phase += rate;
    phase -= $floor(phase);
    pulse_samples++;
  endfunction

  function string describe();
    return $sformatf("band %0d: %.1f us every %.1f us (+-%.1f us), %.1f dB", band, width_us,
                     period_us, jitter_us, power_db);
  endfunction
endclass
