// Satellites and pulse trains of a scenario file written by gen_scenario.py

typedef class jsh_pulse_train;

class jsh_sat;
  int id;
  int band;
  int slot;
  real code_chips;
  real doppler_hz;
  real rate_hz_s;
  real cn0_dbhz;
  real carrier_cycles;
  int epoch_in_symbol;
  string symbols;

  function int symbol(int index);
    if (index >= symbols.len()) return 1;
    return (symbols[index] == "1") ? -1 : 1;
  endfunction
endclass

class jsh_scenario;
  jsh_sat sats[$];
  jsh_pulse_train trains[$];
  int duration_ms = 0;

  function void load(string path);
    int fd;
    int fields;
    string line;
    string word;
    jsh_sat sat;
    jsh_pulse_train train;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jsh_check::fail($sformatf("cannot open scenario %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "duration_ms") begin
        void'($sscanf(line, "%s %d", word, duration_ms));
      end else if (word == "sat") begin
        sat = new();
        fields = $sscanf(
            line,
            "%s %d %d %d %f %f %f %f %f %d %s",
            word,
            sat.id,
            sat.band,
            sat.slot,
            sat.code_chips,
            sat.doppler_hz,
            sat.rate_hz_s,
            sat.cn0_dbhz,
            sat.carrier_cycles,
            sat.epoch_in_symbol,
            sat.symbols
        );
        if (fields != 11) jsh_check::fail($sformatf("bad scenario line: %s", line));
        else sats.push_back(sat);
      end else if (word == "pulse") begin
        train = new();
        fields = $sscanf(line, "%s %d %f %f %f %f %f %f", word, train.band, train.width_us,
                         train.period_us, train.power_db, train.jitter_us, train.first_us,
                         train.offset_hz);
        if (fields != 8) jsh_check::fail($sformatf("bad scenario line: %s", line));
        else trains.push_back(train);
      end else begin
        jsh_check::fail($sformatf("unknown scenario line: %s", line));
      end
    end
    $fclose(fd);
    if (sats.size() == 0) jsh_check::fail($sformatf("scenario %s has no satellites", path));
  endfunction

  function jsh_sat find(int id);
    foreach (sats[k]) if (sats[k].id == id) return sats[k];
    jsh_check::fail($sformatf("scenario has no satellite %0d", id));
    return null;
  endfunction
endclass
