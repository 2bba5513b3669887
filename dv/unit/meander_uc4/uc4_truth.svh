// String truth of one satellite, the samples of the band and dump-level prompts

class uc4_sat;
  int id;
  int slot;
  real cn0_dbhz;
  real doppler_hz;
  real code_chips;
  real carrier_cycles;
  int epoch_in_symbol;
  int symbol_in_string;
  string symbols;

  // Synthesis state, on the same NCO words as the channel
  real amplitude;
  bit [63:0] carr;
  bit [31:0] carr_word;
  bit [31:0] code_frac;
  bit [31:0] code_word;
  int chip;
  int epochs = 0;
  int carrier_offset;

  function int symbol_at(int index);
    if (index < 0 || index >= symbols.len()) return 0;
    return (symbols[index] == "1") ? 1 : 0;
  endfunction

  function bit polarity();
    return (carrier_cycles > 0.25 && carrier_cycles < 0.75);
  endfunction

  // The dump with epoch k of a run whose epoch 0 is truth epoch offset
  function int symbol_of_epoch(longint epoch);
    return int'((longint'(epoch_in_symbol) + epoch) / 10);
  endfunction

  // Mismatches of the 30 symbols that end with symbol last against the pattern
  function int mark_errors(int last, bit [29:0] pattern);
    int errors = 0;
    for (int n = 0; n < 30; n++) if (symbol_at(last - 29 + n) != pattern[29-n]) errors++;
    return errors;
  endfunction

  // String boundaries in truth epochs (the first epoch of each string after the first
  // symbol), and those whose mark a decoder without symbol errors finds within tolerance
  function void string_epochs(int tolerance, bit [29:0] pattern, output longint all[$],
                              output longint good[$]);
    longint epoch;
    all.delete();
    good.delete();
    for (int i = 0; i < symbols.len(); i++) begin
      if ((symbol_in_string + i + 1) % 200 != 0) continue;
      epoch = 10 * longint'(i + 1) - epoch_in_symbol;
      all.push_back(epoch);
      if (i >= 29 && mark_errors(i, pattern) <= tolerance) good.push_back(epoch);
    end
  endfunction

  // Symbol phase p of a run whose epoch 0 is truth epoch offset
  function int phase(longint offset);
    return int'((((1 - epoch_in_symbol - offset) % 10) + 10) % 10);
  endfunction
endclass

class uc4_truth;
  uc4_sat sats[$];
  real rate_hz = 8.0e6;
  real cos_table[1024];
  real sin_table[1024];

  function new();
    for (int k = 0; k < 1024; k++) begin
      cos_table[k] = $cos(2.0 * 3.14159265358979323846 * real'(k) / 1024.0);
      sin_table[k] = $sin(2.0 * 3.14159265358979323846 * real'(k) / 1024.0);
    end
  endfunction

  function void load(string path);
    int fd;
    string line;
    string word;
    uc4_sat sat;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jsh_check::fatal($sformatf("cannot open truth file %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      sat = new();
      if ($sscanf(
              line,
              "%s %d %d %f %f %f %f %d %d %s",
              word,
              sat.id,
              sat.slot,
              sat.cn0_dbhz,
              sat.doppler_hz,
              sat.code_chips,
              sat.carrier_cycles,
              sat.epoch_in_symbol,
              sat.symbol_in_string,
              sat.symbols
          ) != 10 || word != "sat")
        jsh_check::fatal($sformatf("bad truth line: %s", line));
      sat.amplitude = $sqrt(2.0 * (10.0 ** (sat.cn0_dbhz / 10.0)) / rate_hz);
      sat.carrier_offset = int'($floor(sat.carrier_cycles * 1024.0 + 0.5)) & 1023;
      sats.push_back(sat);
    end
    $fclose(fd);
    if (sats.size() == 0) jsh_check::fatal($sformatf("truth file %s has no satellites", path));
  endfunction

  function void set_words(uc4_sat sat, bit [31:0] carr_word, bit [31:0] code_word);
    sat.carr = 0;
    sat.carr_word = carr_word;
    sat.code_word = code_word;
    sat.chip = int'($floor(sat.code_chips));
    sat.code_frac = 32'(longint'((sat.code_chips - $floor(sat.code_chips)) * 4294967296.0));
  endfunction

  static function int level(real x);
    int value;
    value = int'($floor(x));
    if (value > 1) value = 1;
    if (value < -2) value = -2;
    return value;
  endfunction

  function real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979323846 * u2);
  endfunction

  // Prompt of truth epoch t at the dump level: the symbol at the carrier phase with jitter, in
  // noise of sigma per component. The amplitude gives the C/N0 over 1 ms.
  function void prompt(uc4_sat sat, longint t, real sigma, real jitter, output longint p_i,
                       output longint p_q);
    real value;
    real angle;
    value = sigma * $sqrt(2.0 * (10.0 ** (sat.cn0_dbhz / 10.0)) * 1.0e-3);
    if (sat.symbol_at(sat.symbol_of_epoch(t)) == 1) value = -value;
    angle = 2.0 * 3.14159265358979323846 * sat.carrier_cycles + jitter * gauss();
    p_i = longint'($floor(value * $cos(angle) + sigma * gauss() + 0.5));
    p_q = longint'($floor(value * $sin(angle) + sigma * gauss() + 0.5));
  endfunction

  // One 2-bit complex sample of every satellite in unit-sigma Gaussian noise
  function byte unsigned next_sample();
    real u1;
    real u2;
    real radius;
    real x_i;
    real x_q;
    real value;
    int index;
    bit [32:0] code_sum;

    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    x_i = radius * $cos(2.0 * 3.14159265358979323846 * u2);
    x_q = radius * $sin(2.0 * 3.14159265358979323846 * u2);

    foreach (sats[k]) begin
      uc4_sat sat = sats[k];
      index = (int'(sat.carr[31:22]) + sat.carrier_offset) & 1023;
      value = sat.amplitude * jsh_math::ranging_chip(sat.chip);
      if (sat.symbol_at(sat.symbol_of_epoch(sat.epochs)) == 1) value = -value;
      x_i += value * cos_table[index];
      x_q += value * sin_table[index];

      sat.carr += {{32{sat.carr_word[31]}}, sat.carr_word};
      code_sum = {1'b0, sat.code_frac} + {1'b0, sat.code_word};
      sat.code_frac = code_sum[31:0];
      if (code_sum[32]) begin
        sat.chip++;
        if (sat.chip == CODE_LEN) begin
          sat.chip = 0;
          sat.epochs++;
        end
      end
    end
    return {4'(level(x_q)), 4'(level(x_i))};
  endfunction
endclass
