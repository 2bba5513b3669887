// Pulses of a file of dv/scripts/pulse_train.py, each its own length, added to a band's samples

class jsh_pulse_list;
  longint unsigned start[$];
  longint unsigned length[$];
  real rate[$];
  real phase[$];
  real amplitude = 0.0;
  int next = 0;

  function void load(string path);
    int fd;
    string line;
    string word;
    longint unsigned first;
    longint unsigned samples;
    real cycles;
    real offset;
    real db;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jsh_check::fail($sformatf("cannot open pulse train %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "level_db" && $sscanf(line, "%s %f", word, db) == 2) begin
        amplitude = $sqrt(2.0 * (10.0 ** (db / 10.0)));
      end else if (word == "pulse" && $sscanf(
              line, "%s %d %d %f %f", word, first, samples, cycles, offset
          ) == 5) begin
        start.push_back(first);
        length.push_back(samples);
        rate.push_back(cycles);
        phase.push_back(offset);
      end else begin
        jsh_check::fail($sformatf("bad pulse train line: %s", line));
      end
    end
    $fclose(fd);
    if (start.size() == 0 || amplitude == 0.0)
      jsh_check::fail($sformatf("pulse train %s has no pulses or no level", path));
  endfunction

  // The pulse at a sample, against a noise sigma of one; samples come in order
  function void add(longint unsigned sample, inout real x_i, inout real x_q);
    real angle;
    while (next < start.size() && sample >= start[next] + length[next]) next++;
    if (next >= start.size() || sample < start[next]) return;
    angle = 2.0 * 3.14159265358979323846 * (phase[next] + rate[next] * real'(sample - start[next]));
    x_i += amplitude * $cos(angle);
    x_q += amplitude * $sin(angle);
  endfunction
endclass
