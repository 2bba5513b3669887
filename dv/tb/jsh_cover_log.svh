// Sample log of the covergroups, for the coverage script

// Sample a covergroup through the log: `JSH_SAMPLE(group, (arguments)), with no semicolon after it
`define JSH_SAMPLE(GROUP, ARGUMENTS) \
  begin \
    int covered_bins; \
    int total_bins; \
    GROUP.sample ARGUMENTS; \
    void'(GROUP.get_inst_coverage(covered_bins, total_bins)); \
    jsh_cover_log::note(`"GROUP`", jsh_cover_log::values ARGUMENTS, covered_bins, total_bins); \
  end

class jsh_cover_log;
  // Samples by group and argument values, and the bins that the simulator counted last
  static int samples[string];
  static int covered[string];
  static int total[string];

  // The arguments of one sample as text, up to 16 of them; the script pads the rest with zeros
  static function string values(longint v0 = 0, longint v1 = 0, longint v2 = 0, longint v3 = 0,
                                longint v4 = 0, longint v5 = 0, longint v6 = 0, longint v7 = 0,
                                longint v8 = 0, longint v9 = 0, longint v10 = 0, longint v11 = 0,
                                longint v12 = 0, longint v13 = 0, longint v14 = 0,
                                longint v15 = 0);
    longint all[16];
    int last;
    string text;
    all = '{v0, v1, v2, v3, v4, v5, v6, v7, v8, v9, v10, v11, v12, v13, v14, v15};
    last = 0;
    foreach (all[k]) if (all[k] != 0) last = k;
    text = $sformatf("%0d", all[0]);
    for (int k = 1; k <= last; k++) text = {text, $sformatf(" %0d", all[k])};
    return text;
  endfunction

  static function void note(string group, string arguments, int covered_bins, int total_bins);
    string name;
    // A group named through a handle (cov.record) is logged by its own name
    name = group;
    for (int k = group.len() - 1; k >= 0; k--) begin
      if (group[k] == ".") begin
        name = group.substr(k + 1, group.len() - 1);
        break;
      end
    end
    samples[{name, " ", arguments}]++;
    covered[name] = covered_bins;
    total[name] = total_bins;
  endfunction

  // Written at the end of the run to the file of +COVER_FILE, if given
  static function void write();
    string path;
    int file;
    if (!$value$plusargs("COVER_FILE=%s", path)) return;
    file = $fopen(path, "w");
    if (file == 0) begin
      $error("cannot write the covergroup samples to %s", path);
      return;
    end
    $fdisplay(file, "# covergroup samples: sample GROUP COUNT VALUES, bins GROUP COVERED TOTAL");
    foreach (samples[key]) begin
      int space;
      space = 0;
      for (int k = 0; k < key.len(); k++) begin
        if (key[k] == " ") begin
          space = k;
          break;
        end
      end
      $fdisplay(file, "sample %s %0d %s", key.substr(0, space - 1), samples[key],
                key.substr(space + 1, key.len() - 1));
    end
    foreach (covered[group])
      $fdisplay(file, "bins %s %0d %0d", group, covered[group], total[group]);
    $fclose(file);
  endfunction
endclass
