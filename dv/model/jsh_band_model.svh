// Sample stream, slot tables, bias tables and TIC grid of one band

class jsh_bias_table;
  longint unsigned first_tic;
  bit [BIAS_W-1:0] code_bias[NUM_SLOTS];
  bit [BIAS_W-1:0] carr_bias[NUM_SLOTS];
endclass

typedef class jsh_cal_run;

// One enabled stretch of a band's TIC grid. Clearing TIC_CTRL keeps the TICs that the writer
// had passed, and a new enable starts the next run at TIC 0.
class jsh_tic_run;
  longint unsigned base;
  longint unsigned period;
  // TICs passed before the clear, -1 while the run is open
  longint passed = -1;
  // Bounds of the passed count while the clear is not yet placed against the writer
  longint passed_low = 0;
  longint passed_high = 0;
  bit unplaced = 0;
  // Highest TIC_COUNT read during the run
  longint counted = 0;

  function longint unsigned sample(longint unsigned tic);
    return base + tic * period;
  endfunction

  // TICs of the grid whose sample lies below a sample
  function longint unsigned below(longint unsigned limit);
    if (period == 0 || limit <= base) return 0;
    return (limit - base + period - 1) / period;
  endfunction
endclass

class jsh_band_model;
  // Samples past a commit's sample, seen in IN_INDEX, after which the commit has surely taken effect
  localparam int NOTCH_SETTLE_SAMPLES = 64;
  localparam longint unsigned TIC_PERIOD_MIN = 4352;
  int band;
  jsh_cal_run cal;

  // Canonical samples as {q code, i code}, indexed by band sample index
  byte unsigned samples[$];

  // Input format in force (reset: 2 bits, sign-magnitude)
  int width = 2;
  int encoding = 0;
  bit [GEN_W-1:0] tbgen = 0;

  // Slot tables
  bit [31:0] nco_base = 0;
  bit [31:0] nco_spacing = 0;
  bit [4:0] first_slot = 5'h19;
  bit [31:0] chip_rate = 0;
  bit [31:0] ratio[NUM_SLOTS];
  bit [BIAS_W-1:0] staged_code_bias[NUM_SLOTS];
  bit [BIAS_W-1:0] staged_carr_bias[NUM_SLOTS];
  jsh_bias_table tables[$];

  // TIC grid
  bit tic_enable = 0;
  bit [31:0] tic_period = 0;
  bit [SAMPLE_IDX_W-1:0] tic_base = 0;
  jsh_tic_run tic_runs[$];

  // Lower bound of the writer's sample index from the last IN_INDEX_LO read
  longint unsigned index_seen = 0;

  // CW notch. The cascade runs only when a sample is read, because commits and calibration
  // intervals become known here after the ADC monitor has added later samples.
  jsh_notch_cascade notch = new();
  jsh_blanker_model blanker = new();
  byte unsigned blanked[$];
  bit blanked_flag[$];
  bit blanked_break[$];
  bit blanked_cal[$];
  longint unsigned blanker_fed = 0;
  int blank_irqs = 0;
  byte unsigned notched[$];
  bit notched_flag[$];
  longint unsigned break_samples[$];
  longint notch_open_at = -1;
  bit break_pending = 0;

  function new(int band);
    jsh_bias_table reset_table;
    this.band = band;
    cal = new(band);
    foreach (ratio[i]) begin
      ratio[i] = 0;
      staged_code_bias[i] = 0;
      staged_carr_bias[i] = 0;
    end
    reset_table = new();
    reset_table.first_tic = 0;
    foreach (reset_table.code_bias[i]) begin
      reset_table.code_bias[i] = 0;
      reset_table.carr_bias[i] = 0;
    end
    tables.push_back(reset_table);
  endfunction

  function void add_sample(bit [ADC_W-1:0] raw_i, bit [ADC_W-1:0] raw_q);
    int value_i;
    int value_q;
    bit [3:0] code_i;
    bit [3:0] code_q;
    value_i = jsh_math::decode(raw_i, width, encoding);
    value_q = jsh_math::decode(raw_q, width, encoding);
    code_i  = 4'((value_i - 1) / 2);
    code_q  = 4'((value_q - 1) / 2);
    if (break_pending) mark_break();
    break_pending = 0;
    samples.push_back({code_q, code_i});
  endfunction

  // Index of the next sample is the first after an input break (ADC reset)
  function void mark_break();
    break_samples.push_back(longint'(samples.size()));
  endfunction

  // The ADC monitor saw an ADC reset. Tests pop the samples it flushed before the driver runs
  // again, so the next sample added is the first after the break.
  function void adc_reset_seen();
    break_pending = 1;
  endfunction

  function bit first_after_break(longint unsigned n);
    foreach (break_samples[k]) if (break_samples[k] == n) return 1;
    return 0;
  endfunction

  // The interval of the last run that began at or before the sample, as the sequencer hands it over
  function bit in_cal_interval(longint unsigned n);
    bit covered = 0;
    foreach (cal.intervals[k]) if (cal.intervals[k].s0 <= n) covered = (n < cal.intervals[k].finish);
    return covered;
  endfunction

  // The blanker hands a sample on once 32 later samples have entered
  function void take_blanked(jsh_blank_sample_t out);
    if (out.index != longint'(blanked.size()))
      jsh_check::fail($sformatf("band %0d: blanker sample %0d out of order", band, out.index));
    blanked.push_back({4'(out.code_q), 4'(out.code_i)});
    blanked_flag.push_back(out.flag);
    blanked_break.push_back(out.first_after_break);
    blanked_cal.push_back(out.in_cal);
  endfunction

  function bit run_blanker(longint unsigned limit);
    while (longint'(blanked.size()) < limit) begin
      jsh_blank_sample_t out;
      bit irq;
      longint unsigned n;
      n = longint'(blanked.size());
      if (blanker_fed >= longint'(samples.size())) begin
        jsh_check::fail($sformatf("band %0d: sample %0d asked of the blanker, %0d entered", band, n,
                                  blanker_fed));
        return 0;
      end
      if (blanker.step(blanker_fed, int'($signed(samples[blanker_fed][3:0])),
                       int'($signed(samples[blanker_fed][7:4])), first_after_break(blanker_fed),
                       in_cal_interval(blanker_fed), out, irq))
        take_blanked(out);
      blank_irqs += irq;
      blanker_fed++;
    end
    return 1;
  endfunction

  function void run_notch(longint unsigned limit);
    while (longint'(notched.size()) < limit) begin
      longint unsigned n;
      int out_re;
      int out_im;
      bit flag;
      bit irq;
      n = longint'(notched.size());
      if (!run_blanker(n + 1)) return;
      notch.process(n, int'($signed(blanked[n][3:0])), int'($signed(blanked[n][7:4])),
                    blanked_break[n], blanked_cal[n], out_re, out_im, flag, irq, blanked_flag[n]);
      notched.push_back({4'(out_im), 4'(out_re)});
      notched_flag.push_back(flag);
    end
  endfunction

  // Samples that a channel can take: the blanker holds back the last 32, also while it is off
  function longint unsigned ready_count();
    return (samples.size() > BLANK_DELAY) ? longint'(samples.size()) - BLANK_DELAY : 0;
  endfunction

  function bit blanked_at(longint unsigned n);
    run_notch(n + 1);
    return blanked_flag[n];
  endfunction

  // Word 5 of a TIC record: samples flagged from the previous TIC sample up to this one
  longint first_tic_counted = -1;

  function bit [31:0] tic_blank_count(longint unsigned tic);
    longint unsigned low;
    if (first_tic_counted < 0) first_tic_counted = longint'(tic);
    low = (tic <= first_tic_counted) ? 0 : tic_sample(tic - 1);
    return 32'(blanker.flagged_below(tic_sample(tic)) - blanker.flagged_below(low));
  endfunction

  // The same by the place of the TIC among all TICs of the band, so that the first TIC after
  // a restart counts from the last TIC before it
  function bit [31:0] tic_blank_count_in_order(longint unsigned order);
    longint unsigned low;
    if (first_tic_counted < 0) first_tic_counted = longint'(order);
    low = (order <= first_tic_counted) ? 0 : ordered_tic_sample(order - 1);
    return 32'(blanker.flagged_below(ordered_tic_sample(order)) - blanker.flagged_below(low));
  endfunction

  function byte unsigned notched_sample(longint unsigned n);
    run_notch(n + 1);
    return notched[n];
  endfunction

  function bit notched_at(longint unsigned n);
    run_notch(n + 1);
    return notched_flag[n];
  endfunction

  // Notch register writes of the input window. A commit is judged from what the model knows of
  // IN_INDEX: below the last read it is late, at or above the samples driven so far it is not.
  // Anything between depends on the FIFO's timing, and the test must keep clear of it.
  function void notch_write(bit [15:0] offset, bit [31:0] data);
    if (offset >= REG_NOTCH_CTRL0 && offset < REG_NOTCH_CTRL0 + NOTCH_SECTIONS * NOTCH_SECTION_STRIDE) begin
      int s;
      s = int'((offset - REG_NOTCH_CTRL0) / NOTCH_SECTION_STRIDE);
      case ((offset - REG_NOTCH_CTRL0) % NOTCH_SECTION_STRIDE)
        0: notch.write_ctrl(s, data);
        4: notch.write_freq(s, data);
        default: ;
      endcase
      return;
    end
    case (offset)
      REG_NOTCH_GAIN: notch.write_gain(data);
      REG_NOTCH_AT_LO: notch.write_at_lo(data);
      REG_NOTCH_AT_HI: notch.write_at_hi(data);
      default: void'(blanker.write(offset, data));
    endcase
  endfunction

  // The result of a NOTCH_COMMIT write: 0 accepted, 7 COMMIT_LATE, 4 BUSY, 1 CONFIG_REJECTED,
  // -1 undecidable
  function int notch_judge();
    longint unsigned at;
    at = longint'(notch.at);
    if (notch_open_at >= 0) begin
      if (notch_open_at >= longint'(samples.size())) return 4;
      if (notch_open_at + NOTCH_SETTLE_SAMPLES > longint'(index_seen)) return -1;
      notch_open_at = -1;
    end
    if (at < index_seen) return 7;
    if (at < samples.size()) return -1;
    if (blanker.commit_rejected(width)) return 1;
    notch_open_at = longint'(at);
    notch.accept();
    blanker.accept(at);
    return 0;
  endfunction

  function longint unsigned count();
    return longint'(samples.size());
  endfunction

  function bit [31:0] slot_carrier(int slot_index);
    return jsh_math::slot_word(nco_base, nco_spacing, first_slot, slot_index);
  endfunction

  function void commit(longint unsigned tic);
    jsh_bias_table table_new = new();
    table_new.first_tic = tic;
    table_new.code_bias = staged_code_bias;
    table_new.carr_bias = staged_carr_bias;
    tables.push_back(table_new);
  endfunction

  function jsh_bias_table table_for(longint unsigned tic);
    jsh_bias_table found = tables[0];
    foreach (tables[k]) if (tables[k].first_tic <= tic) found = tables[k];
    return found;
  endfunction

  function longint unsigned tic_sample(longint unsigned tic);
    return longint'(tic_base) + tic * longint'(tic_period);
  endfunction

  // Number of the first TIC at or after a sample, or -1 when the TIC is off
  function longint first_tic_from(longint unsigned sample);
    if (!tic_enable || tic_period == 0) return -1;
    if (sample <= tic_base) return 0;
    return (sample - tic_base + tic_period - 1) / tic_period;
  endfunction

  // TIC runs

  // An accepted TIC_CTRL write. A clear keeps the TICs below the sample index at the write,
  // which lies between the last IN_INDEX read and the samples driven so far.
  function void tic_ctrl_write(bit enable);
    jsh_tic_run run;
    if (enable && !tic_enable) begin
      run = new();
      run.base = longint'(tic_base);
      run.period = longint'(tic_period);
      tic_runs.push_back(run);
    end else if (!enable && tic_enable && tic_runs.size() > 0) begin
      run = tic_runs[$];
      run.passed_low = longint'(run.below(index_seen));
      if (run.counted > run.passed_low) run.passed_low = run.counted;
      run.passed_high = longint'(run.below(count()));
      run.passed = run.passed_high;
      run.unplaced = (run.passed_low != run.passed_high);
    end
    tic_enable = enable;
  endfunction

  // TIC_COUNT after a clear gives the TICs passed before it. A stopped run goes on counting
  // them, so a read may still be below the passed count but never falls.
  function void tic_count_read(longint unsigned value);
    jsh_tic_run run;
    if (tic_runs.size() == 0) return;
    run = tic_runs[$];
    if (longint'(value) < run.counted)
      jsh_check::fail($sformatf("band %0d: TIC_COUNT %0d after a read of %0d", band, value, run.counted));
    if (longint'(value) > run.counted) run.counted = longint'(value);
    if (run.passed < 0) return;
    if (!run.unplaced) begin
      if (longint'(value) > run.passed)
        jsh_check::fail($sformatf("band %0d: TIC_COUNT %0d after the clear, %0d TICs passed", band,
                                  value, run.passed));
      return;
    end
    if (longint'(value) < run.passed_low || longint'(value) > run.passed_high) begin
      jsh_check::fail($sformatf("band %0d: TIC_COUNT %0d after the clear, %0d to %0d TICs passed",
                                band, value, run.passed_low, run.passed_high));
      return;
    end
    run.passed = longint'(value);
    run.unplaced = 0;
  endfunction

  // TICs that a run holds: those passed before its clear, every one while it is open, and
  // none of a run that a test closed by clearing tic_enable alone
  function longint run_limit(int k);
    if (tic_runs[k].passed >= 0) return tic_runs[k].passed;
    if (k == tic_runs.size() - 1 && tic_enable) return -1;
    return 0;
  endfunction

  function longint unsigned run_below(int k, longint unsigned limit);
    longint unsigned tics;
    tics = tic_runs[k].below(limit);
    if (run_limit(k) >= 0 && tics > run_limit(k)) tics = run_limit(k);
    return tics;
  endfunction

  // TICs of every run below a sample
  function longint unsigned tics_below(longint unsigned limit);
    longint unsigned total = 0;
    foreach (tic_runs[k]) total += run_below(k, limit);
    return total;
  endfunction

  // The first TIC at or after a sample over every run, with its number in its run. Unsure
  // marks a TIC whose pass before a clear is not yet placed, which may go either way.
  function bit next_tic_at(longint unsigned from_sample, output longint unsigned number,
                           output longint unsigned sample, output bit unsure);
    bit found = 0;
    longint unsigned tic;
    unsure = 0;
    foreach (tic_runs[k]) begin
      tic = tic_runs[k].below(from_sample);
      if (run_limit(k) >= 0 && tic >= run_limit(k)) continue;
      if (found && tic_runs[k].sample(tic) >= sample) continue;
      found  = 1;
      number = tic;
      sample = tic_runs[k].sample(tic);
      unsure = tic_runs[k].unplaced && longint'(tic) >= tic_runs[k].passed_low;
    end
    return found;
  endfunction

  // Sample of the last TIC of any run below a sample, or -1 when there is none
  function longint last_tic_below(longint unsigned limit);
    longint last = -1;
    longint unsigned tics;
    foreach (tic_runs[k]) begin
      tics = run_below(k, limit);
      if (tics > 0 && longint'(tic_runs[k].sample(tics - 1)) > last) last = longint'(tic_runs[k].sample(tics - 1));
    end
    return last;
  endfunction

  // Sample of the last TIC passed by the runs before the latest one, or -1. A restart moves
  // it aside for the lanes, and it stays in view down to block W - 16.
  function longint earlier_tic();
    longint earlier = -1;
    longint limit;
    for (int k = 0; k < tic_runs.size() - 1; k++) begin
      limit = run_limit(k);
      if (limit > 0 && longint'(tic_runs[k].sample(limit - 1)) > earlier)
        earlier = longint'(tic_runs[k].sample(limit - 1));
    end
    return earlier;
  endfunction

  // The restart of the latest run takes effect at the tap only once the tap has delivered the
  // last TIC passed before it. Until then no TIC of the latest run is counted.
  function bit restart_waits_at_tap();
    longint earlier;
    earlier = earlier_tic();
    return earlier >= 0 && longint'(count()) <= earlier + BLANK_DELAY;
  endfunction

  // Result of a TIC_CTRL write: 0 accepted, BAD_ARG, START_LATE, BUSY, or -1 when the sample
  // index at the write may lie on either side of a bound. A base below W, or in or below the
  // block of the last passed TIC, is late. A restart is busy while the stopped run has a
  // passed TIC still to count, and while the TIC moved aside by the restart before is in view
  // and the latest run has passed a TIC too. A passed TIC counts as counted once TIC_COUNT
  // has shown it, and as still to count while the restart waits at the tap.
  function int tic_ctrl_judge(bit enable);
    longint unsigned base_block;
    longint unsigned writer_low;
    longint unsigned writer_high;
    longint last_low;
    longint last_high;
    longint earlier;
    bit late_unsure;
    bit busy_low;
    bit busy_high;
    bit to_count;
    if (!enable || tic_enable) return 0;
    if (tic_period < TIC_PERIOD_MIN) return CMD_BAD_ARG;
    base_block  = longint'(tic_base) / BLOCK_SAMPLES;
    writer_low  = (index_seen > BLANK_DELAY) ? (index_seen - BLANK_DELAY) / BLOCK_SAMPLES : 0;
    writer_high = (count() > BLANK_DELAY) ? (count() - BLANK_DELAY) / BLOCK_SAMPLES : 0;
    last_low    = last_tic_below(index_seen);
    last_high   = last_tic_below(count());
    if (base_block < writer_low) return CMD_START_LATE;
    if (last_low >= 0 && base_block <= longint'(last_low) / BLOCK_SAMPLES) return CMD_START_LATE;
    late_unsure = (base_block < writer_high) ||
        (last_high >= 0 && base_block <= longint'(last_high) / BLOCK_SAMPLES);
    if (tic_runs.size() == 0) return late_unsure ? -1 : 0;
    if (late_unsure) return -1;
    to_count = tic_runs[$].passed > tic_runs[$].counted;
    if (to_count && restart_waits_at_tap()) return CMD_BUSY;
    earlier = earlier_tic();
    busy_high = earlier >= 0 && run_below(tic_runs.size() - 1, count()) > 0 &&
        longint'(earlier) / BLOCK_SAMPLES + RING_BLOCKS >= longint'(index_seen) / BLOCK_SAMPLES;
    busy_low = earlier >= 0 && run_below(tic_runs.size() - 1, index_seen) > 0 &&
        longint'(earlier) / BLOCK_SAMPLES + RING_BLOCKS >= longint'(count()) / BLOCK_SAMPLES;
    if (busy_low != busy_high) return -1;
    if (busy_low) return CMD_BUSY;
    return to_count ? -1 : 0;
  endfunction

  // TIC records of a band come run by run in TIC order
  function bit ordered_tic(longint unsigned order, output longint unsigned number,
                           output longint unsigned sample);
    longint limit;
    foreach (tic_runs[k]) begin
      limit = run_limit(k);
      if (limit < 0 || order < limit) begin
        number = order;
        sample = tic_runs[k].sample(order);
        return 1;
      end
      order -= limit;
    end
    return 0;
  endfunction

  function longint unsigned ordered_tic_sample(longint unsigned order);
    longint unsigned number;
    longint unsigned sample;
    if (!ordered_tic(order, number, sample)) return '1;
    return sample;
  endfunction

  // Place among all TICs of the band of a TIC number of the newest run
  function longint unsigned order_of(longint unsigned number);
    longint unsigned order = number;
    for (int k = 0; k < tic_runs.size() - 1; k++) order += longint'(run_limit(k));
    return order;
  endfunction
endclass
