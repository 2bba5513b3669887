// Pulse blanker of one band: detector, 32-sample delay line and blank flags
//
// Each sample's power goes into a window sum that we compare against a slow
// mean of the power, and a sample whose window rises above R / 16 times the
// mean sets the detector. Every sample then passes a delay line of 32 samples,
// so a detection can flag the P samples ahead of it that are still in the
// line, and Q samples after it through the post-blank count. A run of flags
// longer than the maximum length releases the blanker until the run ends.
module jsh_blanker
  import jsh_pkg::*;
#(
    localparam int LEAVE_AHEAD = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Formatted samples in index order, at least four cycles apart
    input logic    i_valid,
    input sample_t i_sample,
    input sidx_t   i_index,
    input logic    i_gap,
    input logic    i_break,

    input logic  i_cal_active,
    input sidx_t i_cal_start,
    input sidx_t i_cal_end,

    // Commit accepted by the register block, with the staged settings
    input logic       i_commit,
    input sidx_t      i_commit_at,
    input blank_cfg_t i_staged,

    output logic    o_valid,
    output sample_t o_sample,
    output sidx_t   o_index,
    output logic    o_gap,
    output logic    o_break,
    output logic    o_bypass,
    output logic    o_flag,

    // Ring entries that the oldest three samples of the line will need
    output logic [LEAVE_AHEAD-1:0][1:0] o_leave_need,
    output logic                        o_line_enter,

    output logic                    o_enabled,
    output logic                    o_pending_enable,
    output logic [BLANK_MEAN_W-1:0] o_level,
    output logic [            31:0] o_count,
    output logic [            31:0] o_pulses,
    output logic [             3:0] o_status,
    output logic                    o_irq
);

  localparam int DEPTH = BLANK_DELAY;
  localparam int WINDOW_MAX = 1 << BLANK_WINDOW_MAX_LOG2;
  localparam int SUM_W = BLANK_POWER_W + BLANK_WINDOW_MAX_LOG2;
  localparam int R_W = 8;
  localparam int PART_W = BLANK_MEAN_W / 4;
  localparam int PRODUCT_W = BLANK_MEAN_W + R_W;
  localparam int DIFF_W = BLANK_MEAN_W + 1;
  localparam int AGE_W = $clog2(DEPTH);
  localparam int SCALE_SHIFT = 4 + BLANK_MEAN_FRAC_W;

  typedef struct packed {
    logic    filled;
    logic    segment;
    logic    bypass;
    logic    gap;
    logic    brk;
    logic    would;
    sample_t sample;
    sidx_t   index;
  } entry_t;

  function automatic logic [BLANK_POWER_W-1:0] square(input code_t code);
    logic signed [2*CODE_W+1:0] value;
    value = (2 * CODE_W + 2)'($signed({code, 1'b1}));
    return BLANK_POWER_W'(value * value);
  endfunction

  // The oldest power of the window, L clamped to 2..5 by the register
  function automatic logic [BLANK_POWER_W-1:0] window_end(
      input logic [WINDOW_MAX-1:0][BLANK_POWER_W-1:0] history, input logic [2:0] window_log2);
    unique case (window_log2)
      3'd2: return history[3];
      3'd3: return history[7];
      3'd4: return history[15];
      default: return history[WINDOW_MAX-1];
    endcase
  endfunction

  function automatic logic [1:0] ring_need(input logic filled, input logic gap,
                                           input logic [2:0] position);
    if (!filled) return 2'd0;
    return 2'(gap) + 2'(position == 3'd7);
  endfunction

  // Settings
  logic                                                pending_r;
  sidx_t                                               pending_at_r;
  blank_cfg_t                                          pending_cfg_r;
  // The mean of the in-force set is never read, mean_r holds the mean
  /* verilator lint_off UNUSEDSIGNAL */
  blank_cfg_t                                          cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                mean_loaded_r;
  logic                                                commit_now;

  // Entry
  logic                                                cal_seen_r;
  sidx_t                                               cal_start_r;
  sidx_t                                               cal_end_r;
  logic                                                in_interval;
  logic        [               4:1]                    phase_r;
  entry_t                                              cur_r;
  logic        [ BLANK_POWER_W-1:0]                    power_r;
  logic                                                active;

  // Window and detector
  logic        [    WINDOW_MAX-1:0][BLANK_POWER_W-1:0] history_r;
  logic        [ BLANK_POWER_W-1:0]                    power_out;
  logic        [    WINDOW_MAX-2:0][BLANK_POWER_W-1:0] history_kept;
  logic        [         SUM_W-1:0]                    sum_r;
  logic        [         SUM_W-1:0]                    sum_base;
  logic        [               3:0][   R_W+PART_W-1:0] ratio_part_r;
  logic        [     PRODUCT_W-1:0]                    product_r;
  logic        [     PRODUCT_W-1:0]                    threshold;
  logic signed [        DIFF_W-1:0]                    diff_r;
  // The mean steps modulo 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        DIFF_W-1:0]                    diff_shifted_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  BLANK_MEAN_W-1:0]                    mean_r;
  logic        [  BLANK_MEAN_W-1:0]                    mean_next_r;
  logic                                                detect_r;
  logic                                                update_mean;

  // Flags
  logic                                                prev_detect_r;
  logic                                                prev_base;
  logic        [  BLANK_POST_W-1:0]                    post_r;
  logic        [  BLANK_POST_W-1:0]                    post_base;
  logic        [         AGE_W-1:0]                    age_r;
  logic        [         AGE_W-1:0]                    age_base;
  logic                                                would;
  logic        [         DEPTH-1:0]                    mark;
  entry_t      [         DEPTH-1:0]                    line_r;
  entry_t                                              leave;
  logic                                                leaving;
  logic        [BLANK_MAXLEN_W-1:0]                    run_r;
  logic        [BLANK_MAXLEN_W-1:0]                    run_base;
  logic        [BLANK_MAXLEN_W-1:0]                    run_next;
  logic                                                released_r;
  logic                                                released_base;
  logic                                                released_next;
  logic                                                flag;

  // Output and counters
  logic                                                out_valid_r;
  sample_t                                             out_sample_r;
  sidx_t                                               out_index_r;
  logic                                                out_gap_r;
  logic                                                out_break_r;
  logic                                                out_bypass_r;
  logic                                                out_flag_r;
  logic        [              31:0]                    count_r;
  logic        [              31:0]                    pulses_r;
  logic                                                status_detect_r;
  logic                                                irq_r;

  // Pending commit. The register block judges BUSY against the notch's
  // pending commit, which the cascade takes after us, so ours is always free.
  assign commit_now = i_valid && pending_r && (i_index >= pending_at_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      pending_at_r <= '0;
      pending_cfg_r <= '0;
    end else if (i_commit) begin
      pending_r <= 1'b1;
      pending_at_r <= i_commit_at;
      pending_cfg_r <= i_staged;
    end else if (commit_now) begin
      pending_r <= 1'b0;
    end
  end

  // Calibration interval, taken a cycle late as the cascade does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_seen_r  <= 1'b0;
      cal_start_r <= '0;
      cal_end_r   <= '0;
    end else begin
      cal_seen_r  <= cal_seen_r || i_cal_active;
      cal_start_r <= i_cal_start;
      cal_end_r   <= i_cal_end;
    end
  end

  assign in_interval = cal_seen_r && (i_index >= cal_start_r) && (i_index < cal_end_r);

  // Entry: steps 1 and 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[3:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      cur_r <= '{
          filled: 1'b1,
          segment: commit_now || i_break,
          bypass: in_interval,
          gap: i_gap,
          brk: i_break,
          would: 1'b0,
          sample : i_sample,
          index: i_index
      };
      power_r <= square(i_sample.i) + square(i_sample.q);
    end
  end

  assign active = cfg_r.ctrl.enable && !cur_r.bypass;

  // Cycle 1: window, R times each byte of m and the mean difference. Halves
  // of 8 x 16 missed the clock in the large build.
  assign power_out = window_end(history_r, cfg_r.ctrl.window_log2);
  assign history_kept = cur_r.segment ? '0 : history_r[WINDOW_MAX-2:0];
  assign sum_base = cur_r.segment ? '0 : sum_r - SUM_W'(power_out);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      sum_r <= '0;
    end else if (phase_r[1]) begin
      if (active) begin
        history_r <= {history_kept, power_r};
        sum_r <= sum_base + SUM_W'(power_r);
      end else if (cur_r.segment) begin
        history_r <= '0;
        sum_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r[1]) begin
      for (int part = 0; part < 4; part++) begin
        ratio_part_r[part] <= (R_W + PART_W)'(cfg_r.ctrl.ratio) *
                              (R_W + PART_W)'(mean_r[part*PART_W+:PART_W]);
      end
      diff_r <= $signed({1'b0, power_r, BLANK_MEAN_FRAC_W'(0)}) - $signed({1'b0, mean_r});
    end
  end

  // Cycle 2: R x m and the shifted difference. The products of the even
  // bytes do not overlap, nor do those of the odd ones, so one add joins all
  // four.
  always_ff @(posedge i_clk) begin
    if (phase_r[2]) begin
      product_r      <= {ratio_part_r[3], ratio_part_r[1], PART_W'(0)} +
                        PRODUCT_W'({ratio_part_r[2], ratio_part_r[0]});
      diff_shifted_r <= diff_r >>> cfg_r.ctrl.mean_shift;
    end
  end

  // Cycle 3: the candidate mean, a stage after the shift because shift and
  // add together missed the clock
  always_ff @(posedge i_clk) begin
    if (phase_r[3]) begin
      mean_next_r <= mean_r + BLANK_MEAN_W'(diff_shifted_r);
    end
  end

  // Cycle 3: the detector. 16 x S x 2^22 > R x m x 2^L holds exactly when S
  // is above R x m >> (26 - L), because the left side has no bits below 2^26.
  assign threshold = product_r >> (SCALE_SHIFT - int'(cfg_r.ctrl.window_log2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_r <= 1'b0;
    end else if (phase_r[3]) begin
      detect_r <= active && (PRODUCT_W'(sum_r) > threshold);
    end
  end

  // Cycle 4: the mean, step 6 and the delay line
  assign update_mean = active && !(detect_r && !released_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '{
          ctrl: BLANK_CTRL_RESET,
          post_blank: BLANK_POST_RESET,
          max_length: BLANK_MAXLEN_RESET,
          mean: BLANK_MEAN_RESET
      };
      mean_r <= BLANK_MEAN_RESET;
      mean_loaded_r <= 1'b0;
    end else begin
      if (phase_r[4] && update_mean) begin
        mean_r <= mean_next_r;
      end
      // The commit of the next sample lands on the same edge as our update
      // and wins, because its step 1 comes after our step 5
      if (commit_now) begin
        cfg_r <= pending_cfg_r;
        if (!mean_loaded_r) begin
          mean_r <= pending_cfg_r.mean;
          mean_loaded_r <= 1'b1;
        end
      end
    end
  end

  assign post_base = cur_r.segment ? '0 : post_r;
  assign prev_base = cur_r.segment ? 1'b0 : prev_detect_r;
  assign age_base = cur_r.segment ? '0 : age_r;
  assign would = active && (detect_r || (post_base != '0));

  always_comb begin
    for (int pos = 0; pos < DEPTH; pos++) begin
      mark[pos] = active && detect_r && (pos < int'(cfg_r.ctrl.pre_blank)) &&
                  (pos < int'(age_base)) && !line_r[pos].bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_r <= '0;
      prev_detect_r <= 1'b0;
      age_r <= '0;
      pulses_r <= '0;
      status_detect_r <= 1'b0;
    end else if (phase_r[4]) begin
      post_r <= post_base;
      prev_detect_r <= prev_base;
      age_r <= (age_base == '1) ? age_base : age_base + 1'b1;
      if (active) begin
        prev_detect_r <= detect_r;
        if (detect_r) begin
          post_r <= cfg_r.post_blank;
        end else if (post_base != '0) begin
          post_r <= post_base - 1'b1;
        end
        if (detect_r && !prev_base) begin
          pulses_r <= pulses_r + 1'b1;
        end
      end
      status_detect_r <= detect_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else if (phase_r[4]) begin
      line_r[0] <= cur_r;
      line_r[0].would <= would;
      for (int pos = 1; pos < DEPTH; pos++) begin
        line_r[pos] <= line_r[pos-1];
        line_r[pos].would <= line_r[pos-1].would || mark[pos-1];
      end
    end
  end

  always_comb begin
    for (int ahead = 0; ahead < LEAVE_AHEAD; ahead++) begin
      o_leave_need[ahead] = ring_need(line_r[DEPTH-1-ahead].filled, line_r[DEPTH-1-ahead].gap,
                                      line_r[DEPTH-1-ahead].index[2:0]);
    end
  end

  assign o_line_enter = phase_r[4];

  // Step 7: the sample that leaves, its run and the release
  assign leave = line_r[DEPTH-1];
  assign leaving = phase_r[4] && leave.filled;
  assign run_base = leave.segment ? '0 : run_r;
  assign released_base = leave.segment ? 1'b0 : released_r;

  always_comb begin
    run_next = run_base;
    released_next = released_base;
    flag = 1'b0;
    if (!leave.bypass) begin
      if (!leave.would) begin
        run_next = '0;
        released_next = 1'b0;
      end else if (run_base < cfg_r.max_length) begin
        run_next = run_base + 1'b1;
        flag = 1'b1;
      end else begin
        released_next = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
      released_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      irq_r <= leaving && released_next && !released_r;
      if (leaving) begin
        run_r <= run_next;
        released_r <= released_next;
      end
    end
  end

  // Step 8: output, with the flagged codes at 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_flag_r <= 1'b0;
      out_gap_r <= 1'b0;
      out_break_r <= 1'b0;
      out_bypass_r <= 1'b0;
      count_r <= '0;
    end else begin
      out_valid_r <= leaving;
      if (leaving) begin
        out_flag_r <= flag;
        out_gap_r <= leave.gap;
        out_break_r <= leave.brk;
        out_bypass_r <= leave.bypass;
        count_r <= count_r + 32'(flag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (leaving) begin
      out_sample_r <= flag ? '0 : leave.sample;
      out_index_r  <= leave.index;
    end
  end

  assign o_valid = out_valid_r;
  assign o_sample = out_sample_r;
  assign o_index = out_index_r;
  assign o_gap = out_gap_r;
  assign o_break = out_break_r;
  assign o_bypass = out_bypass_r;
  assign o_flag = out_flag_r;

  // Status
  assign o_enabled = cfg_r.ctrl.enable;
  assign o_pending_enable = pending_r && pending_cfg_r.ctrl.enable;
  assign o_level = mean_r;
  assign o_count = count_r;
  assign o_pulses = pulses_r;
  assign o_status = {released_r, out_flag_r, status_detect_r, cfg_r.ctrl.enable};
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  // One sample per four-cycle slot
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid |-> (phase_r[3:1] == '0));

  // Samples arrive in index order
  sidx_t last_index_r;
  logic  seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (i_valid) begin
      seen_r <= 1'b1;
      last_index_r <= i_index;
    end
  end
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid && seen_r |-> i_index > last_index_r);

  // The interval never moves behind a sample that already entered
  assert property (@(posedge i_clk) disable iff (!past_valid) seen_r && $changed(
      cal_start_r
  ) |-> cal_start_r > last_index_r);
  assert property (@(posedge i_clk) disable iff (!past_valid) seen_r && $changed(
      cal_end_r
  ) |-> cal_end_r > last_index_r);

  // The line moves only when a sample enters, and a sample leaves only then
  assert property (@(posedge i_clk) disable iff (!past_valid) !phase_r[4] |=> $stable(line_r));
  assert property (@(posedge i_clk) disable iff (!past_valid) o_valid |-> $past(phase_r[4]));

  // The line keeps index order, and it is full before anything leaves
  assert property (@(posedge i_clk) disable iff (!reset_done) leaving |-> leave.index < cur_r.index);
  assert property (@(posedge i_clk) disable iff (!reset_done)
    leaving |-> (line_r[DEPTH-2].filled && line_r[0].filled));

  // Flags only within a segment: no mark reaches past the segment start or
  // into the calibration interval, and a bypassed or disabled sample has none
  assert property (@(posedge i_clk) disable iff (!reset_done)
    phase_r[4] && cur_r.segment |-> (mark == '0));
  assert property (@(posedge i_clk) disable iff (!reset_done)
    phase_r[4] && !active |-> !would && (mark == '0));
  assert property (@(posedge i_clk) disable iff (!reset_done) leaving && leave.bypass |-> !flag);

  // The release comes only after X flagged samples of one run, and a flag
  // only with a would-be flag
  assert property (@(posedge i_clk) disable iff (!reset_done)
    leaving && released_next && !released_base |-> run_base >= cfg_r.max_length);
  assert property (@(posedge i_clk) disable iff (!reset_done) leaving && flag |-> leave.would);

  // Flagged samples leave with codes 0 and are counted once
  assert property (@(posedge i_clk) disable iff (!reset_done) o_valid && o_flag |-> o_sample == '0);
  assert property (@(posedge i_clk) disable iff (!past_valid) count_r != $past(
      count_r
  ) |-> $past(
      leaving && flag
  ));

  // A pulse rises only on a detection, and the mean never moves for a
  // detected sample while the blanker holds
  assert property (@(posedge i_clk) disable iff (!past_valid) pulses_r != $past(
      pulses_r
  ) |-> $past(
      phase_r[4] && detect_r
  ));
  assert property (@(posedge i_clk) disable iff (!past_valid)
    phase_r[4] && detect_r && !released_r && !commit_now |=> $stable(
      mean_r
  ));

  // The byte products add up to R x m, since R is as wide as a byte of m
  assert property (@(posedge i_clk) disable iff (!reset_done)
    phase_r[3] |-> product_r == PRODUCT_W'(cfg_r.ctrl.ratio) * PRODUCT_W'(mean_r));

  // m holds from the difference in cycle 1 to the candidate in cycle 3
  assert property (@(posedge i_clk) disable iff (!past_valid) phase_r[1] || phase_r[2] |=> $stable(
      mean_r
  ));

  // The window sum is the sum of its history
  logic [SUM_W+4:0] history_sum;
  always_comb begin
    history_sum = '0;
    for (int pos = 0; pos < WINDOW_MAX; pos++) begin
      if (pos < (1 << cfg_r.ctrl.window_log2)) history_sum += (SUM_W + 5)'(history_r[pos]);
    end
  end
  assert property (@(posedge i_clk) disable iff (!reset_done)
    phase_r[3] |-> (SUM_W + 5)'(sum_r) == history_sum);
`endif

endmodule
