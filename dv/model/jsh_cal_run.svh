// Calibration runs of one band: registers, batch starts, results and the committed tables

class jsh_cal_interval;
  longint unsigned s0;
  longint unsigned finish = '1;
endclass

class jsh_cal_run;
  int band;

  // Registers (reset values of the interface specification)
  int base = 0;
  int count = 14;
  bit [15:0] half_spacing = 16'd1638;
  int epochs = 20;
  bit [31:0] c1[NUM_SLOTS];
  bit [31:0] c3[NUM_SLOTS];
  int latency = 0;

  // Run in progress
  bit requested = 0;
  bit running = 0;
  longint unsigned s0;
  bit s1_known = 0;
  longint unsigned s1;
  int batch = 0;
  int batch_first;
  int batch_size;
  jsh_cal_config setup;
  bit solved[NUM_SLOTS];
  bit [BIAS_W-1:0] code_bias[NUM_SLOTS];
  bit [BIAS_W-1:0] carr_bias[NUM_SLOTS];
  jsh_cal_window windows[NUM_SLOTS];
  longint unsigned last_close;
  bit committed = 0;
  int runs = 0;
  jsh_cal_start starts[$];

  // Intervals handed to the loop processor, oldest first
  jsh_cal_interval intervals[$];

  function new(int band);
    this.band = band;
    foreach (c1[i]) begin
      c1[i] = -32'sd62259;
      c3[i] = 0;
    end
  endfunction

  function void reg_write(int offset, bit [31:0] data);
    case (offset)
      'h00: begin
        base = int'(data[5:0]);
        count = int'(data[11:8]);
        half_spacing = data[31:16];
      end
      'h0C: latency = int'(data[7:0]);
      'h3C: epochs = int'(data[7:0]);
      default: ;
    endcase
  endfunction

  // Offset within the band's curve block
  function void curve_write(int offset, bit [31:0] data);
    if (offset < 4 * NUM_SLOTS) c1[offset/4] = data;
    else if (offset >= 'h40 && offset < 'h40 + 4 * NUM_SLOTS) c3[(offset-'h40)/4] = data;
  endfunction

  // Generator words that a start would form now from the slot table
  function jsh_cal_config configure(jsh_band_model band_model);
    bit [31:0] words[NUM_SLOTS];
    foreach (words[i]) words[i] = band_model.slot_carrier(i);
    return jsh_cal_math::configure(words, band_model.chip_rate, count, epochs);
  endfunction

  // An accepted CAL_CMD start
  function void request(jsh_band_model band_model);
    requested = 1;
    running = 0;
    committed = 0;
    s1_known = 0;
    batch = 0;
    setup = configure(band_model);
    foreach (solved[i]) begin
      solved[i] = 0;
      windows[i] = null;
    end
    runs++;
  endfunction

  function int batches();
    return setup.batches;
  endfunction

  // Starts of one batch, in slot order
  function void plan_batch(int index);
    jsh_cal_start start;
    batch = index;
    batch_first = index * setup.count;
    batch_size = (NUM_SLOTS - batch_first < setup.count) ? NUM_SLOTS - batch_first : setup.count;
    start = jsh_cal_math::start_at(index, s0, latency, setup);
    starts.push_back(start);
    for (int m = 0; m < batch_size; m++)
      windows[batch_first+m] = new(batch_first + m, setup.epochs);
  endfunction

  function void on_first_marker(longint unsigned index);
    jsh_cal_interval interval = new();
    s0 = index;
    interval.s0 = index;
    intervals.push_back(interval);
    if (!requested) return;
    running = 1;
    plan_batch(0);
  endfunction

  function void on_last_marker(longint unsigned index);
    s1 = index;
    s1_known = 1;
    if (intervals.size() > 0) intervals[$].finish = index + longint'(latency) + 1;
  endfunction

  // End of an interval whose S1 was not seen, as the design reports it
  function void set_finish(longint unsigned finish);
    if (intervals.size() > 0) intervals[$].finish = finish;
  endfunction

  // Whether a tracking dump at sample whose epoch began at prev is coasted. Every interval
  // counts, so a dump inside the last run's interval coasts after the next run's S0 as well.
  function bit coasts(longint unsigned prev, longint unsigned sample);
    foreach (intervals[k]) if (intervals[k].s0 < sample && prev < intervals[k].finish) return 1;
    return 0;
  endfunction

  // A closed window; the table keeps the negated offset and the phase as it is
  function void take_result(jsh_cal_window window);
    longint negated;
    negated = -longint'(window.tau);
    if (negated > 32767) negated = 32767;
    code_bias[window.slot] = 16'(negated);
    carr_bias[window.slot] = 16'(window.theta);
    solved[window.slot] = 1;
    last_close = window.close_sample;
  endfunction

  function bit all_solved();
    foreach (solved[i]) if (!solved[i]) return 0;
    return 1;
  endfunction

  function bit batch_solved();
    for (int m = 0; m < batch_size; m++) if (!solved[batch_first+m]) return 0;
    return 1;
  endfunction

  function bit [15:0] solved_mask();
    bit [15:0] mask = 0;
    foreach (solved[i]) mask[i] = solved[i];
    return mask;
  endfunction
endclass
