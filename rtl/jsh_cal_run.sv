// Calibration run controller of one band
//
// An accepted run forms the generator configuration from the slot table and
// enables the generator. The first marker gives S0, from which each batch of
// reserved channels is started in calibration mode at a block just before its
// window, with the generator's phases taken back to that block. Results of the
// loop processor fill the slot tables batch by batch, and once all 14 slots are
// solved we commit them, stop the channels and the generator and wait for S1.
// Any abort cause before the commit takes the same way out without the commit.
module jsh_cal_run
  import jsh_pkg::*;
  import jsh_cal_tables_pkg::*;
#(
    parameter int BAND = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run commands and settings of the band
    input logic                           i_start,
    input logic                           i_abort,
    input logic      [          CH_W-1:0] i_base,
    input logic      [               3:0] i_count,
    input logic      [HALF_SPACING_W-1:0] i_half_spacing,
    input logic      [               7:0] i_window,
    input logic      [               3:0] i_window_code,
    input logic      [               7:0] i_latency,
    input logic      [              31:0] i_timeout,
    input slot_cfg_t                      i_slot_cfg,

    // Band state
    input block_t                 i_writer_block,
    input sidx_t                  i_sample_index,
    input logic                   i_marker_valid,
    input sidx_t                  i_marker_index,
    input logic                   i_input_lost,
    input logic                   i_adc_in_reset,
    input logic   [TIC_NUM_W-1:0] i_tic_count,

    // Stop events of the scheduler and calibration results
    input logic         i_stop_valid,
    input ch_t          i_stop_ch,
    input stop_reason_e i_stop_reason,
    input logic         i_result_valid,
    input cal_result_t  i_result,

    // Scheduler command and query, NCO commit, each held until answered
    output logic        o_cmd_valid,
    output cal_cmd_t    o_cmd,
    input  logic        i_cmd_done,
    input  cmd_result_e i_cmd_result,

    output logic       o_query_valid,
    output cal_query_t o_query,
    input  logic       i_query_done,
    input  logic       i_query_idle,

    output logic        o_commit_valid,
    output cal_commit_t o_commit,
    input  logic        i_commit_done,
    input  cmd_result_e i_commit_result,

    // Generator
    output logic                             o_gen_enable,
    output logic [NUM_SLOTS-1:0][FREQ_W-1:0] o_carr_words,
    output logic [   FREQ_W-1:0]             o_chip_rate,
    output logic [NUM_SLOTS-1:0][       3:0] o_slot_batch,
    output logic [           7:0]             o_window,
    output logic [           3:0]             o_batches,
    input  logic                             i_gen_running,

    // Loop processor
    output logic        o_cal_active,
    output sidx_t       o_cal_start,
    output sidx_t       o_cal_end,
    output logic  [3:0] o_window_code,

    // Status
    output logic                   o_busy,
    output logic   [          2:0] o_phase,
    output logic   [          3:0] o_outcome,
    output logic                   o_s1_seen,
    output logic   [          3:0] o_batch,
    output logic   [NUM_SLOTS-1:0] o_solved,
    output sidx_t                  o_s0,
    output sidx_t                  o_s1,
    output logic   [TIC_NUM_W-1:0] o_commit_tic,
    output block_t                 o_batch_block,
    output logic                   o_irq_done,
    output logic                   o_irq_abort
);

  localparam int K_W = 28;
  localparam int OPEN_W = 12;
  localparam int DIVIDEND_W = OPEN_W + CHIP_IDX_W + PHASE_W;
  localparam int GUARD_SAMPLES = 16;
  localparam int SLOT_W = SLOT_IDX_W;
  localparam int LOST_SETTLE = 8;
  localparam int BETWEEN_SETTLE = 8;
  localparam int S1_WAIT = 256;
  localparam logic [BAND_W-1:0] BAND_ID = BAND_W'(BAND);
  localparam sidx_t OPEN_END = '1;
  localparam int SAMPLE_HALF_W = SAMPLE_IDX_W / 2;

  // Outcome codes of CAL_STATUS
  localparam logic [3:0] OUT_DONE = 4'd1;
  localparam logic [3:0] OUT_HOST = 4'd2;
  localparam logic [3:0] OUT_CHANNEL = 4'd3;
  localparam logic [3:0] OUT_ADC_RESET = 4'd4;
  localparam logic [3:0] OUT_INPUT_LOST = 4'd5;
  localparam logic [3:0] OUT_TIMEOUT = 4'd6;
  localparam logic [3:0] OUT_START = 4'd7;
  localparam logic [3:0] OUT_MARKER = 4'd8;

  typedef enum logic [3:0] {
    R_IDLE,
    R_CONFIG,
    R_WAIT_S0,
    R_PHASE,
    R_START,
    R_SOLVE,
    R_BATCH_STOP,
    R_BETWEEN,
    R_COMMIT,
    R_STOP,
    R_GEN_OFF
  } run_state_e;

  run_state_e state_r;

  // Settings of the run
  logic [CH_W-1:0] base_r;
  logic [3:0] count_r;
  logic [7:0] window_r;
  logic [3:0] window_code_r;
  logic [HALF_SPACING_W-1:0] half_r;
  logic [7:0] latency_r;
  logic [31:0] timeout_r;

  // Generator configuration
  logic config_ready;
  logic [NUM_SLOTS-1:0][FREQ_W-1:0] words;
  logic [NUM_SLOTS-1:0][FREQ_W-1:0] offsets;
  logic [FREQ_W-1:0] chip_rate;
  sidx_t start_index_r;
  logic enable_r;
  logic enabled_r;

  // Markers and interval
  logic s0_valid_r;
  sidx_t s0_r;
  logic s1_valid_r;
  sidx_t s1_r;
  logic active_r;
  sidx_t end_r;
  logic [8:0] s1_wait_r;

  // Guard against a late marker of an earlier run
  logic guard_r;
  sidx_t guard_index_r;
  logic guard_high_gt_r;
  logic guard_high_eq_r;
  logic guard_low_ge_r;
  logic [1:0] guard_settle_r;
  logic guard_passed;

  // Batches
  logic [3:0] batch_r;
  logic [SLOT_W-1:0] batch_first_r;
  logic [3:0] batch_size_r;
  logic [NUM_SLOTS-1:0] batch_slots_r;
  block_t batch_block_r;
  logic [3:0] member_r;
  logic [NUM_SLOTS-1:0] started_r;
  logic cmd_pending_r;
  block_t cmd_block_r;
  logic [3:0] settle_r;
  logic query_pending_r;

  // Phase arithmetic: KOPEN by restoring division, then the block and K
  logic [2:0] phase_step_r;
  logic [OPEN_W-1:0] open_epochs_r;
  logic [DIVIDEND_W-1:0] dividend_r;
  logic [FREQ_W-1:0] div_rem_r;
  logic [K_W-1:0] k_open_r;
  logic [5:0] div_bit_r;
  logic [FREQ_W:0] div_trial;
  logic [SAMPLE_HALF_W+1:0] open_low_r;
  sidx_t open_sum_r;
  logic signed [K_W-1:0] k_r;
  logic phase_start_r;
  logic phase_done;
  logic [CHIP_IDX_W-1:0] phase_chip;
  logic [PHASE_W-1:0] phase_code_frac;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] phase_carr_frac;
  logic [CHIP_IDX_W-1:0] start_chip_r;
  logic [PHASE_W-1:0] start_frac_r;
  logic start_ready_r;
  logic [PHASE_W-1:0] member_offset_r;
  logic [CHIP_IDX_W-1:0] next_chip_r;

  // Results and commit
  logic [NUM_SLOTS-1:0] solved_r;
  logic [NUM_SLOTS-1:0][BIAS_W-1:0] code_bias;
  logic [NUM_SLOTS-1:0][BIAS_W-1:0] carr_bias;
  logic committed_r;
  logic [TIC_NUM_W-1:0] tic_count_r;
  logic [TIC_NUM_W-1:0] commit_tic_r;
  logic [TIC_NUM_W-1:0] commit_req_tic_r;

  // Aborts
  logic aborting_r;
  logic [3:0] outcome_r;
  logic [31:0] timer_r;
  logic lost_pending_r;
  logic [3:0] lost_settle_r;
  logic [3:0] cause;
  logic irq_done_r;
  logic irq_abort_r;

  block_t writer_r;

  logic run_live;
  logic abortable;

  assign run_live = state_r != R_IDLE;
  assign abortable = run_live && !committed_r && !aborting_r && state_r != R_STOP &&
      state_r != R_GEN_OFF;

  // Channel of member m of the batch, and whether it was started
  function automatic logic [CH_W-1:0] member_channel(input logic [3:0] member);
    return base_r + CH_W'(member);
  endfunction

  function automatic logic member_started(input logic [NUM_SLOTS-1:0] started,
                                          input logic [3:0] member);
    logic value;
    value = 1'b0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (int'(member) == index) value = started[index];
    end
    return value;
  endfunction

  logic stop_member_valid;
  logic [CH_W-1:0] stop_offset;

  assign stop_offset = i_stop_ch - base_r;

  always_comb begin
    stop_member_valid = 1'b0;
    for (int member = 0; member < NUM_SLOTS; member++) begin
      if (int'(stop_offset) == member && started_r[member]) begin
        stop_member_valid = 1'b1;
      end
    end
  end

  // Abort causes, lowest code first
  logic channel_stopped;
  logic result_take;

  assign channel_stopped = i_stop_valid && stop_member_valid &&
      (i_stop_reason == STOP_HOST || i_stop_reason == STOP_LOST || i_stop_reason == STOP_OVERRUN);

  always_comb begin
    cause = '0;
    if (i_abort) cause = OUT_HOST;
    else if (channel_stopped) cause = OUT_CHANNEL;
    else if (i_adc_in_reset) cause = OUT_ADC_RESET;
    else if (lost_pending_r && lost_settle_r == '0) cause = OUT_INPUT_LOST;
    else if (timer_r >= timeout_r) cause = OUT_TIMEOUT;
    else if (state_r == R_PHASE && phase_step_r == 3'd3 && k_open_r[K_W-1]) begin
      cause = OUT_TIMEOUT;
    end else if (state_r == R_START && i_cmd_done && i_cmd_result != CMD_OK) cause = OUT_START;
  end

  // Phase of the generator at the batch start
  jsh_cal_phase #(
      .K_W(K_W)
  ) u_phase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (phase_start_r),
      .i_k         (k_r),
      .i_chip_rate (chip_rate),
      .i_carr_words(words),
      .o_done      (phase_done),
      .o_chip      (phase_chip),
      .o_code_frac (phase_code_frac),
      .o_carr_frac (phase_carr_frac)
  );

  // Results of the running batch
  jsh_cal_results #(
      .BAND(BAND)
  ) u_results (
      .i_clk         (i_clk),
      .i_live        (state_r == R_START || state_r == R_SOLVE),
      .i_base        (base_r),
      .i_batch_first (batch_first_r),
      .i_batch_size  (batch_size_r),
      .i_result_valid(i_result_valid),
      .i_result      (i_result),
      .o_take        (result_take),
      .o_code_bias   (code_bias),
      .o_carr_bias   (carr_bias)
  );

  // Code phase of the member's slot, ahead of the common code by its offset
  logic [SLOT_W-1:0] member_slot;
  logic [PHASE_W-1:0] member_offset;
  logic member_ahead;
  logic [PHASE_W-1:0] member_frac;

  assign member_slot = batch_first_r + SLOT_W'(member_r);

  always_comb begin
    member_offset = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (int'(member_slot) == slot) begin
        member_offset = CAL_CODE_OFFSET[slot];
      end
    end
  end

  // The offset is registered a cycle before the start is issued, because the
  // slot decode and the carry into the chip index missed the clock in one cycle
  always_ff @(posedge i_clk) begin
    member_offset_r <= member_offset;
    next_chip_r <= phase_chip + 1'b1;
  end

  assign {member_ahead, member_frac} = {1'b0, phase_code_frac} + {1'b0, member_offset_r};

  // KOPEN = floor((open x 511 x 2^32 + R - 1) / R), one quotient bit a cycle
  assign div_trial = {div_rem_r, dividend_r[DIVIDEND_W-1]} - {1'b0, chip_rate};

  // Batch of the next slots
  logic [SLOT_W:0] slots_left;
  logic [3:0] next_size;

  assign slots_left = (SLOT_W + 1)'(NUM_SLOTS) - (SLOT_W + 1)'(batch_first_r);
  assign next_size  = ((SLOT_W + 1)'(count_r) < slots_left) ? count_r : slots_left[3:0];

  function automatic logic [NUM_SLOTS-1:0] slot_range(input logic [SLOT_W-1:0] first,
                                                      input logic [3:0] size);
    logic [NUM_SLOTS-1:0] range;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      range[slot] = slot >= int'(first) && slot < int'(first) + int'(size);
    end
    return range;
  endfunction

  // Generator configuration
  jsh_cal_config u_config (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (state_r == R_IDLE && i_start),
      .i_step       (state_r == R_CONFIG),
      .i_slot_cfg   (i_slot_cfg),
      .i_count      (i_count),
      .i_window     (i_window),
      .i_grid20     (i_window_code[0]),
      .o_ready      (config_ready),
      .o_words      (words),
      .o_offsets    (offsets),
      .o_batch      (o_slot_batch),
      .o_chip_rate  (chip_rate),
      .o_window     (o_window),
      .o_batches    (o_batches)
  );

  // The sample index passed the guard, compared in halves a cycle late
  always_ff @(posedge i_clk) begin
    guard_high_gt_r <= i_sample_index[SAMPLE_IDX_W-1:SAMPLE_HALF_W] >
        guard_index_r[SAMPLE_IDX_W-1:SAMPLE_HALF_W];
    guard_high_eq_r <= i_sample_index[SAMPLE_IDX_W-1:SAMPLE_HALF_W] ==
        guard_index_r[SAMPLE_IDX_W-1:SAMPLE_HALF_W];
    guard_low_ge_r <= i_sample_index[SAMPLE_HALF_W-1:0] >= guard_index_r[SAMPLE_HALF_W-1:0];
  end

  assign guard_passed = guard_settle_r == '0 &&
      (guard_high_gt_r || (guard_high_eq_r && guard_low_ge_r));

  // Run sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= R_IDLE;
      base_r <= '0;
      count_r <= '0;
      window_r <= '0;
      window_code_r <= '0;
      half_r <= '0;
      latency_r <= '0;
      timeout_r <= '0;
      start_index_r <= '0;
      enable_r <= 1'b0;
      enabled_r <= 1'b0;
      s0_valid_r <= 1'b0;
      s0_r <= '0;
      s1_valid_r <= 1'b0;
      s1_r <= '0;
      active_r <= 1'b0;
      end_r <= OPEN_END;
      s1_wait_r <= '0;
      guard_r <= 1'b0;
      guard_index_r <= '0;
      guard_settle_r <= '0;
      batch_r <= '0;
      batch_first_r <= '0;
      batch_size_r <= '0;
      batch_slots_r <= '0;
      batch_block_r <= '0;
      member_r <= '0;
      started_r <= '0;
      cmd_pending_r <= 1'b0;
      cmd_block_r <= '0;
      settle_r <= '0;
      query_pending_r <= 1'b0;
      phase_step_r <= '0;
      open_epochs_r <= '0;
      dividend_r <= '0;
      div_rem_r <= '0;
      k_open_r <= '0;
      div_bit_r <= '0;
      open_low_r <= '0;
      open_sum_r <= '0;
      k_r <= '0;
      phase_start_r <= 1'b0;
      start_chip_r <= '0;
      start_frac_r <= '0;
      start_ready_r <= 1'b0;
      solved_r <= '0;
      committed_r <= 1'b0;
      tic_count_r <= '0;
      commit_tic_r <= '0;
      commit_req_tic_r <= '0;
      aborting_r <= 1'b0;
      outcome_r <= '0;
      timer_r <= '0;
      lost_pending_r <= 1'b0;
      lost_settle_r <= '0;
      irq_done_r <= 1'b0;
      irq_abort_r <= 1'b0;
      writer_r <= '0;
    end else begin
      phase_start_r <= 1'b0;
      irq_done_r <= 1'b0;
      irq_abort_r <= 1'b0;
      writer_r <= i_writer_block;
      tic_count_r <= i_tic_count;

      // Timer and the settling of an input-lost pulse
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
      if (abortable && i_input_lost && !lost_pending_r) begin
        lost_pending_r <= 1'b1;
        lost_settle_r  <= 4'(LOST_SETTLE - 1);
      end else if (lost_pending_r && lost_settle_r != '0) begin
        lost_settle_r <= lost_settle_r - 1'b1;
      end

      if (abortable && cause != '0) begin
        aborting_r <= 1'b1;
        outcome_r  <= cause;
      end

      // Late-marker guard: a marker while no run waits for S0 is the late one,
      // and an ADC reset flushes it
      if (guard_settle_r != '0) begin
        guard_settle_r <= guard_settle_r - 1'b1;
      end
      if (i_adc_in_reset || (i_marker_valid && (state_r == R_IDLE || state_r == R_CONFIG))) begin
        guard_r <= 1'b0;
      end else if (guard_r && i_input_lost) begin
        guard_index_r  <= i_sample_index + SAMPLE_IDX_W'(GUARD_SAMPLES);
        guard_settle_r <= 2'd2;
      end

      // Markers: the first after the enable is S0 and the next S1
      if (i_marker_valid && run_live && state_r != R_CONFIG) begin
        if (!s0_valid_r) begin
          s0_valid_r <= 1'b1;
          s0_r <= i_marker_index;
          active_r <= 1'b1;
          end_r <= OPEN_END;
        end else if (!s1_valid_r) begin
          s1_valid_r <= 1'b1;
          s1_r <= i_marker_index;
          end_r <= i_marker_index + SAMPLE_IDX_W'(latency_r) + 1'b1;
        end
      end

      // Results
      if (result_take) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (int'(i_result.slot) == slot) begin
            solved_r[slot] <= 1'b1;
          end
        end
      end

      // Commands complete
      if (i_cmd_done) begin
        cmd_pending_r <= 1'b0;
      end

      case (state_r)
        R_IDLE: begin
          if (i_start) begin
            state_r <= R_CONFIG;
            base_r <= i_base;
            count_r <= i_count;
            window_r <= i_window;
            window_code_r <= i_window_code;
            half_r <= i_half_spacing;
            latency_r <= i_latency;
            timeout_r <= i_timeout;
            start_index_r <= i_sample_index;
            timer_r <= '0;
            enabled_r <= 1'b0;
            s0_valid_r <= 1'b0;
            s1_valid_r <= 1'b0;
            batch_r <= '0;
            batch_first_r <= '0;
            open_epochs_r <= '0;
            started_r <= '0;
            solved_r <= '0;
            committed_r <= 1'b0;
            aborting_r <= 1'b0;
            lost_pending_r <= 1'b0;
            outcome_r <= '0;
          end
        end

        // Generator configuration, then the enable. The input FIFO holds its
        // write side for some ADC cycles after a reset and drops samples there
        // without counting them, so we enable only once samples have reached
        // the core since the run was accepted, or S0 could be lost unseen, and
        // only once a late marker of an earlier run can no longer arrive. S0 of
        // 512 or more keeps the block before the first window in the ring.
        R_CONFIG: begin
          if (config_ready && aborting_r) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (config_ready && i_sample_index != start_index_r &&
                       |i_sample_index[SAMPLE_IDX_W-1:BLOCK_SHIFT+1] && (!guard_r || guard_passed)) begin
            enable_r  <= 1'b1;
            enabled_r <= 1'b1;
            timer_r   <= '0;
            state_r   <= R_WAIT_S0;
          end
        end

        R_WAIT_S0: begin
          if (aborting_r) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (s0_valid_r) begin
            state_r <= R_PHASE;
            phase_step_r <= '0;
            timer_r <= '0;
          end
        end

        // KOPEN of the batch, B = ((S0 + CAL_LATENCY + KOPEN) >> 8) - 1 and
        // K = KOPEN - 256 - the low byte of that sum, then the phase pipeline.
        // The 48-bit sum is taken in two halves, as one 48-bit add had too
        // little margin.
        R_PHASE: begin
          if (aborting_r) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else begin
            case (phase_step_r)
              3'd0: begin
                // The low word R - 1 makes the quotient the ceiling
                dividend_r <= {(OPEN_W + CHIP_IDX_W)'(open_epochs_r) * (OPEN_W + CHIP_IDX_W)'(CODE_LEN),
                               chip_rate - 1'b1};
                div_rem_r <= '0;
                k_open_r <= '0;
                div_bit_r <= '0;
                batch_size_r <= next_size;
                batch_slots_r <= slot_range(batch_first_r, next_size);
                phase_step_r <= (open_epochs_r == '0) ? 3'd3 : 3'd1;
              end
              3'd1: begin
                dividend_r <= dividend_r << 1;
                div_bit_r <= div_bit_r + 1'b1;
                if (!div_trial[FREQ_W]) begin
                  div_rem_r <= div_trial[FREQ_W-1:0];
                  k_open_r  <= {k_open_r[K_W-2:0], 1'b1};
                end else begin
                  div_rem_r <= {div_rem_r[FREQ_W-2:0], dividend_r[DIVIDEND_W-1]};
                  k_open_r  <= {k_open_r[K_W-2:0], 1'b0};
                end
                if (int'(div_bit_r) == DIVIDEND_W - 1) phase_step_r <= 3'd3;
              end
              3'd3: begin
                open_low_r <= (SAMPLE_HALF_W + 2)'(s0_r[SAMPLE_HALF_W-1:0]) +
                    (SAMPLE_HALF_W + 2)'(latency_r) + (SAMPLE_HALF_W + 2)'(k_open_r[SAMPLE_HALF_W-1:0]);
                phase_step_r <= 3'd4;
              end
              3'd4: begin
                open_sum_r <= {s0_r[SAMPLE_IDX_W-1:SAMPLE_HALF_W] +
                               SAMPLE_HALF_W'(k_open_r[K_W-1:SAMPLE_HALF_W]) +
                               SAMPLE_HALF_W'(open_low_r[SAMPLE_HALF_W+1:SAMPLE_HALF_W]),
                               open_low_r[SAMPLE_HALF_W-1:0]};
                phase_step_r <= 3'd5;
              end
              3'd5: begin
                batch_block_r <= open_sum_r[SAMPLE_IDX_W-1:BLOCK_SHIFT] - 1'b1;
                k_r <= $signed(k_open_r) - K_W'(BLOCK_SAMPLES) - K_W'(open_sum_r[BLOCK_SHIFT-1:0]);
                phase_start_r <= 1'b1;
                phase_step_r <= 3'd6;
              end
              default: begin
                if (phase_done) begin
                  state_r  <= R_START;
                  member_r <= '0;
                end
              end
            endcase
          end
        end

        // Starts in slot order, one command at a time
        R_START: begin
          if (!cmd_pending_r) begin
            if (aborting_r) begin
              state_r <= R_STOP;
              member_r <= '0;
              start_ready_r <= 1'b0;
            end else if (member_r < batch_size_r && !start_ready_r) begin
              start_ready_r <= 1'b1;
            end else if (member_r < batch_size_r) begin
              start_ready_r <= 1'b0;
              cmd_pending_r <= 1'b1;
              cmd_block_r   <= batch_block_r;
              start_chip_r  <= member_ahead ? next_chip_r : phase_chip;
              start_frac_r  <= member_frac;
            end else begin
              state_r <= R_SOLVE;
            end
          end else if (i_cmd_done) begin
            for (int index = 0; index < NUM_SLOTS; index++) begin
              if (i_cmd_result == CMD_OK && int'(member_r) == index) begin
                started_r[index] <= 1'b1;
              end
            end
            member_r <= member_r + 1'b1;
          end
        end

        R_SOLVE: begin
          if (aborting_r) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if ((solved_r & batch_slots_r) == batch_slots_r) begin
            if (int'(batch_first_r) + int'(batch_size_r) >= NUM_SLOTS) begin
              state_r <= R_COMMIT;
              commit_req_tic_r <= tic_count_r + 1'b1;
            end else begin
              state_r  <= R_BATCH_STOP;
              member_r <= '0;
            end
          end
        end

        // Stops of a finished batch, then the wait until the channels are idle
        R_BATCH_STOP: begin
          if (!cmd_pending_r) begin
            if (member_r >= batch_size_r) begin
              state_r <= aborting_r ? R_STOP : R_BETWEEN;
              member_r <= '0;
              started_r <= '0;
              query_pending_r <= 1'b0;
              settle_r <= '0;
            end else if (member_started(started_r, member_r)) begin
              cmd_pending_r <= 1'b1;
              cmd_block_r   <= writer_r + 1'b1;
            end else begin
              member_r <= member_r + 1'b1;
            end
          end else if (i_cmd_done) begin
            member_r <= member_r + 1'b1;
          end
        end

        R_BETWEEN: begin
          if (aborting_r && !query_pending_r) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (settle_r != '0) begin
            settle_r <= settle_r - 1'b1;
            if (settle_r == 4'd1) begin
              state_r <= R_PHASE;
              phase_step_r <= '0;
              batch_r <= batch_r + 1'b1;
              batch_first_r <= batch_first_r + SLOT_W'(batch_size_r);
              open_epochs_r <= open_epochs_r + OPEN_W'(window_r);
              timer_r <= '0;
            end
          end else if (!query_pending_r) begin
            query_pending_r <= 1'b1;
          end else if (i_query_done) begin
            query_pending_r <= 1'b0;
            if (i_query_idle) begin
              settle_r <= 4'(BETWEEN_SETTLE);
            end
          end
        end

        // Commit, tried again until it is taken or the run is aborted
        R_COMMIT: begin
          if (i_commit_done) begin
            if (i_commit_result == CMD_OK) begin
              committed_r <= 1'b1;
              commit_tic_r <= o_commit.tic;
              state_r <= R_STOP;
              member_r <= '0;
            end else if (aborting_r) begin
              state_r  <= R_STOP;
              member_r <= '0;
            end else begin
              commit_req_tic_r <= tic_count_r + 1'b1;
            end
          end
        end

        // Stops of the running batch, then the generator and S1
        R_STOP: begin
          if (!cmd_pending_r) begin
            if (member_r >= count_r) begin
              state_r   <= R_GEN_OFF;
              enable_r  <= 1'b0;
              s1_wait_r <= '0;
            end else if (member_started(started_r, member_r)) begin
              cmd_pending_r <= 1'b1;
              cmd_block_r   <= writer_r + 1'b1;
            end else begin
              member_r <= member_r + 1'b1;
            end
          end else if (i_cmd_done) begin
            member_r <= member_r + 1'b1;
          end
        end

        R_GEN_OFF: begin
          if (i_gen_running) begin
            s1_wait_r <= '0;
          end else if (s1_valid_r || s1_wait_r == 9'(S1_WAIT - 1)) begin
            state_r   <= R_IDLE;
            active_r  <= 1'b0;
            started_r <= '0;
            if (s0_valid_r && !s1_valid_r) begin
              end_r <= i_sample_index + SAMPLE_IDX_W'(latency_r) + 1'b1;
            end
            if (enabled_r && !s1_valid_r) begin
              guard_r <= 1'b1;
              guard_index_r <= i_sample_index + SAMPLE_IDX_W'(GUARD_SAMPLES);
              guard_settle_r <= 2'd2;
            end
            // A marker still missing at the end of the wait, for example behind a
            // held input FIFO, ends the run with its own cause, committed or not
            if (aborting_r) begin
              irq_abort_r <= 1'b1;
            end else if (enabled_r && !(s0_valid_r && s1_valid_r)) begin
              outcome_r   <= OUT_MARKER;
              irq_abort_r <= 1'b1;
            end else if (committed_r) begin
              outcome_r  <= OUT_DONE;
              irq_done_r <= 1'b1;
            end else begin
              irq_abort_r <= 1'b1;
            end
          end else begin
            s1_wait_r <= s1_wait_r + 1'b1;
          end
        end

        default: state_r <= R_IDLE;
      endcase
    end
  end

  // Requests
  always_comb begin
    o_cmd_valid = cmd_pending_r;
    o_cmd = '0;
    o_cmd.ch = member_channel(member_r);
    o_cmd.block = cmd_block_r;
    if (state_r == R_START) begin
      o_cmd.op = OP_START;
      o_cmd.cfg.band = BAND_ID;
      o_cmd.cfg.slot = batch_first_r + SLOT_W'(member_r);
      o_cmd.cfg.profile = '0;
      o_cmd.cfg.mode = MODE_CAL;
      o_cmd.cfg.half_spacing = half_r;
      o_cmd.chip = start_chip_r;
      o_cmd.code_frac = start_frac_r;
      o_cmd.carr_frac = '0;
      o_cmd.doppler = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (int'(batch_first_r) + int'(member_r) == slot) begin
          o_cmd.carr_frac = phase_carr_frac[slot];
          o_cmd.doppler = offsets[slot];
        end
      end
      o_cmd.reason = STOP_NONE;
    end else begin
      o_cmd.op = OP_STOP;
      o_cmd.reason = (state_r == R_STOP && !committed_r) ? STOP_CAL_ABORT : STOP_CAL_DONE;
    end
  end

  always_comb begin
    o_query_valid = query_pending_r;
    o_query.band  = BAND_ID;
    o_query.count = CH_W'(count_r);
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      o_query.mask[channel] = channel >= int'(base_r) && channel < int'(base_r) + int'(count_r);
    end
  end

  assign o_commit_valid = state_r == R_COMMIT;
  assign o_commit.band = BAND_ID;
  assign o_commit.tic = commit_req_tic_r;
  assign o_commit.code_bias = code_bias;
  assign o_commit.carr_bias = carr_bias;

  // Outputs
  assign o_gen_enable = enable_r;
  assign o_carr_words = words;
  assign o_chip_rate = chip_rate;
  assign o_cal_active = active_r;
  assign o_cal_start = s0_r;
  assign o_cal_end = end_r;
  assign o_window_code = window_code_r;
  assign o_busy = run_live;
  assign o_outcome = outcome_r;
  assign o_s1_seen = s1_valid_r;
  assign o_batch = batch_r;
  assign o_solved = solved_r;
  assign o_s0 = s0_r;
  assign o_s1 = s1_r;
  assign o_commit_tic = commit_tic_r;
  assign o_batch_block = batch_block_r;
  assign o_irq_done = irq_done_r;
  assign o_irq_abort = irq_abort_r;

  always_comb begin
    case (state_r)
      R_IDLE: o_phase = 3'd0;
      R_CONFIG, R_WAIT_S0: o_phase = 3'd1;
      R_PHASE, R_START, R_SOLVE: o_phase = 3'd2;
      R_BATCH_STOP, R_BETWEEN: o_phase = 3'd3;
      R_COMMIT: o_phase = 3'd4;
      default: o_phase = 3'd5;
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  property p_cmd_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid && !i_cmd_done |=> o_cmd_valid && $stable(
        o_cmd
    );
  endproperty
  a_cmd_held :
  assert property (p_cmd_held);

  property p_done_has_cmd;
    @(posedge i_clk) disable iff (!i_rst_n) i_cmd_done |-> o_cmd_valid;
  endproperty
  a_done_has_cmd :
  assert property (p_done_has_cmd);

  property p_query_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_query_valid && !i_query_done |=> o_query_valid && $stable(
        o_query
    );
  endproperty
  a_query_held :
  assert property (p_query_held);

  property p_commit_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit_valid && !i_commit_done |=> o_commit_valid && $stable(
        o_commit
    );
  endproperty
  a_commit_held :
  assert property (p_commit_held);

  // A commit is made only with every slot solved and never after an abort
  property p_commit_complete;
    @(posedge i_clk) disable iff (!i_rst_n) o_commit_valid |-> solved_r == '1;
  endproperty
  a_commit_complete :
  assert property (p_commit_complete);

  property p_enable_off_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == R_IDLE |-> !enable_r;
  endproperty
  a_enable_off_when_idle :
  assert property (p_enable_off_when_idle);

  // The generator configuration changes only with the enable low
  property p_config_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) enable_r |-> $stable(
        words
    ) && $stable(
        chip_rate
    );
  endproperty
  a_config_quiet :
  assert property (p_config_quiet);
`endif

endmodule
