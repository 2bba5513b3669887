// Pulse blanker of one band, bit-exact

// One sample in the delay line, and as it leaves
typedef struct {
  longint unsigned index;
  int code_i;
  int code_q;
  bit first_after_break;
  bit in_cal;
  bit segment_start;
  int segment;
  bit judged;
  bit would_flag;
  bit flag;
} jsh_blank_sample_t;

class jsh_blanker_settings;
  longint unsigned at;
  bit [31:0] ctrl;
  bit [31:0] post;
  bit [31:0] max_length;
  bit [31:0] mean;
endclass

class jsh_blanker_model;
  localparam longint unsigned MEAN_MASK = (64'd1 << BLANK_MEAN_W) - 1;

  // Staging registers and commits on their way
  bit [31:0] staged_ctrl;
  bit [31:0] staged_post;
  bit [31:0] staged_max_length;
  bit [31:0] staged_mean;
  jsh_blanker_settings queued[$];

  // Settings in force
  bit enable;
  int window_log2;
  int pre_blank;
  int mean_shift;
  int ratio;
  int post_blank;
  int max_length;
  bit mean_loaded;

  // Detector, window and flags
  bit [31:0] mean;
  int window[$];
  longint window_sum;
  int post_count;
  bit previous_detect;
  int segment;
  jsh_blank_sample_t line[$];
  int run;
  bit released;

  // Counters and status
  bit [31:0] flagged_count;
  bit [31:0] pulses;
  bit last_detect;
  bit last_flag;
  longint unsigned flagged_index[$];

  // Counts for coverage and reports
  longint entered;
  int commits_taken;
  int commits_with_break;
  int commits_in_bypass;
  int releases;
  int runs_cut;
  longint released_samples;
  longint bypassed_samples;

  function new();
    reset();
  endfunction

  // Core reset: settings, window, line, counters and release
  function void reset();
    staged_ctrl = 32'(BLANK_CTRL_RESET);
    staged_post = 32'(BLANK_POST_RESET);
    staged_max_length = 32'(BLANK_MAXLEN_RESET);
    staged_mean = BLANK_MEAN_RESET;
    queued.delete();
    load(staged_ctrl, staged_post, staged_max_length);
    mean_loaded = 0;
    mean = BLANK_MEAN_RESET;
    window.delete();
    window_sum = 0;
    post_count = 0;
    previous_detect = 0;
    segment = 0;
    line.delete();
    run = 0;
    released = 0;
    flagged_count = 0;
    pulses = 0;
    last_detect = 0;
    last_flag = 0;
    flagged_index.delete();
    entered = 0;
    commits_taken = 0;
    commits_with_break = 0;
    commits_in_bypass = 0;
    releases = 0;
    runs_cut = 0;
    released_samples = 0;
    bypassed_samples = 0;
  endfunction

  static function int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Staging writes as they read back
  function void write_ctrl(bit [31:0] value);
    blank_ctrl_t c;
    c = blank_ctrl_t'(value);
    c.reserved_23_21 = '0;
    c.reserved_15_13 = '0;
    c.reserved_7 = 1'b0;
    c.reserved_3_1 = '0;
    c.window_log2 = 3'(clamp(int'(c.window_log2), BLANK_L_MIN, BLANK_L_MAX));
    c.mean_shift = 5'(clamp(int'(c.mean_shift), BLANK_A_MIN, BLANK_A_MAX));
    staged_ctrl = 32'(c);
  endfunction

  function void write_post(bit [31:0] value);
    staged_post = 32'(value[BLANK_POST_W-1:0]);
  endfunction

  function void write_max_length(bit [31:0] value);
    staged_max_length = 32'(clamp(int'(value[BLANK_MAXLEN_W-1:0]), 1, 65535));
  endfunction

  function void write_mean(bit [31:0] value);
    staged_mean = value;
  endfunction

  // A register write of the input window; returns 1 when the offset is the blanker's
  function bit write(bit [15:0] offset, bit [31:0] data);
    case (offset)
      REG_BLANK_CTRL: write_ctrl(data);
      REG_BLANK_POST: write_post(data);
      REG_BLANK_MAXLEN: write_max_length(data);
      REG_BLANK_MEAN: write_mean(data);
      default: return 0;
    endcase
    return 1;
  endfunction

  function bit [31:0] status();
    return {28'b0, released, last_flag, last_detect, enable};
  endfunction

  function bit [31:0] read(bit [15:0] offset);
    case (offset)
      REG_BLANK_CTRL: return staged_ctrl;
      REG_BLANK_POST: return staged_post;
      REG_BLANK_MAXLEN: return staged_max_length;
      REG_BLANK_MEAN: return staged_mean;
      REG_BLANK_LEVEL: return mean;
      REG_BLANK_COUNT: return flagged_count;
      REG_BLANK_PULSES: return pulses;
      REG_BLANK_STATUS: return status();
      default: return 0;
    endcase
  endfunction

  // Refusals at 1 bit: a commit with the staged enable, and a width write while any enable
  // is staged, pending or in force
  function bit commit_rejected(int width);
    return width == 1 && staged_ctrl[0];
  endfunction

  function bit width_rejected(int width);
    return width == 1 && (staged_ctrl[0] || may_enable());
  endfunction

  // An accepted commit takes a copy of the staged settings
  function void accept(longint unsigned at);
    jsh_blanker_settings settings = new();
    settings.at = at;
    settings.ctrl = staged_ctrl;
    settings.post = staged_post;
    settings.max_length = staged_max_length;
    settings.mean = staged_mean;
    queued.push_back(settings);
  endfunction

  function bit pending();
    return queued.size() > 0;
  endfunction

  function bit may_enable();
    bit any;
    any = enable;
    foreach (queued[k]) any |= queued[k].ctrl[0];
    return any;
  endfunction

  function void load(bit [31:0] ctrl, bit [31:0] post, bit [31:0] max_len);
    blank_ctrl_t c;
    c = blank_ctrl_t'(ctrl);
    enable = c.enable;
    window_log2 = int'(c.window_log2);
    pre_blank = int'(c.pre_blank);
    mean_shift = int'(c.mean_shift);
    ratio = int'(c.ratio);
    post_blank = int'(post[BLANK_POST_W-1:0]);
    max_length = int'(max_len[BLANK_MAXLEN_W-1:0]);
  endfunction

  static function int power(int code_i, int code_q);
    int v_i;
    int v_q;
    v_i = 2 * code_i + 1;
    v_q = 2 * code_q + 1;
    return v_i * v_i + v_q * v_q;
  endfunction

  // The comparison of the detector, exact in integers
  function bit detector(longint sum);
    return (16 * sum * (longint'(1) << BLANK_MEAN_FRAC_W)) >
        (longint'(ratio) * longint'(mean) * (longint'(1) << window_log2));
  endfunction

  function void update_mean(int p);
    longint difference;
    difference = (longint'(p) << BLANK_MEAN_FRAC_W) - longint'(mean);
    mean = 32'((longint'(mean) + (difference >>> mean_shift)) & MEAN_MASK);
  endfunction

  // One sample from the format stage. When the line is full, the sample 32 places ahead leaves
  // and is returned with its flag and codes; irq is set when the blanker releases on it.
  function bit step(input longint unsigned index, input int code_i, input int code_q,
                    input bit first_after_break, input bit in_cal, output jsh_blank_sample_t out,
                    output bit irq);
    jsh_blank_sample_t s;
    bit start;
    bit detect;
    int p;

    irq   = 0;
    start = 0;
    entered++;

    // Commit
    if (queued.size() > 0 && index >= queued[0].at) begin
      jsh_blanker_settings settings;
      settings = queued.pop_front();
      load(settings.ctrl, settings.post, settings.max_length);
      if (!mean_loaded) mean = settings.mean;
      mean_loaded = 1;
      start = 1;
      commits_taken++;
      commits_with_break += first_after_break;
      commits_in_bypass += in_cal;
    end

    // Segment start
    if (first_after_break) start = 1;
    if (start) begin
      segment++;
      window.delete();
      window_sum = 0;
      post_count = 0;
      previous_detect = 0;
    end

    s.index = index;
    s.code_i = code_i;
    s.code_q = code_q;
    s.first_after_break = first_after_break;
    s.in_cal = in_cal;
    s.segment_start = start;
    s.segment = segment;
    s.judged = !in_cal && enable;
    s.would_flag = 0;
    s.flag = 0;

    // Detector, mean and would-be flags
    detect = 0;
    if (in_cal) bypassed_samples++;
    if (s.judged) begin
      p = power(code_i, code_q);
      window.push_back(p);
      window_sum += p;
      if (window.size() > (1 << window_log2)) window_sum -= window.pop_front();
      detect = detector(window_sum);
      if (!(detect && !released)) update_mean(p);

      if (detect) begin
        s.would_flag = 1;
        for (int k = 0; k < pre_blank && k < line.size(); k++) begin
          int j;
          j = line.size() - 1 - k;
          if (line[j].segment == segment && !line[j].in_cal) line[j].would_flag = 1;
        end
        post_count = post_blank;
        if (!previous_detect) pulses++;
      end else if (post_count > 0) begin
        s.would_flag = 1;
        post_count--;
      end
      previous_detect = detect;
    end
    last_detect = detect;

    // Delay line and release
    line.push_back(s);
    if (line.size() <= BLANK_DELAY) return 0;
    out = line.pop_front();
    if (out.segment_start) begin
      runs_cut += (run > 0);
      run = 0;
      released = 0;
    end
    if (out.in_cal) begin
      out.flag = 0;
    end else if (!out.would_flag) begin
      run = 0;
      released = 0;
      out.flag = 0;
    end else if (run < max_length) begin
      run++;
      out.flag = 1;
    end else begin
      irq = !released;
      releases += irq;
      released = 1;
      out.flag = 0;
    end
    released_samples += released;

    // Counters and the output codes
    last_flag = out.flag;
    if (out.flag) begin
      flagged_count++;
      flagged_index.push_back(out.index);
      out.code_i = 0;
      out.code_q = 0;
    end
    return 1;
  endfunction

  // Flagged samples with an index below a limit, since the core reset
  function longint unsigned flagged_below(longint unsigned limit);
    int low;
    int high;
    low  = 0;
    high = flagged_index.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (flagged_index[middle] < limit) low = middle + 1;
      else high = middle;
    end
    return longint'(low);
  endfunction
endclass
