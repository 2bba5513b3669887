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
    output logic [          7:0]             o_window,
    output logic [          3:0]             o_batches,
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

  localparam int SLOT_W = SLOT_IDX_W;
  localparam int BETWEEN_SETTLE = 8;
  localparam int S1_WAIT = 256;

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

  // Markers
  logic s0_valid;
  sidx_t s0;
  logic s1_valid;
  logic guard_open;
  logic [8:0] s1_wait_r;
  logic run_finish;

  // Batches
  logic [SLOT_W-1:0] batch_first;
  logic [3:0] batch_size;
  logic [NUM_SLOTS-1:0] batch_slots;
  block_t batch_block;
  logic [3:0] member_r;
  logic [NUM_SLOTS-1:0] started_r;
  logic cmd_pending_r;
  block_t cmd_block_r;
  logic [3:0] settle_r;
  logic query_pending_r;

  // Batch start and the code phase of each member
  logic phase_begin;
  logic phase_next;
  logic phase_overflow;
  logic phase_done;
  logic [CHIP_IDX_W-1:0] member_chip;
  logic [PHASE_W-1:0] member_frac;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] phase_carr_frac;
  logic [CHIP_IDX_W-1:0] start_chip_r;
  logic [PHASE_W-1:0] start_frac_r;
  logic start_ready_r;

  // Results and commit
  logic [NUM_SLOTS-1:0] solved;
  logic committed;
  logic batch_solved;
  logic last_batch;

  logic aborting;
  block_t writer_r;
  logic run_live;

  assign run_live = state_r != R_IDLE;

  // Whether member m of the batch was started
  function automatic logic member_started(input logic [NUM_SLOTS-1:0] started,
                                          input logic [3:0] member);
    logic value;
    value = 1'b0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (int'(member) == index) value = started[index];
    end
    return value;
  endfunction

  logic gen_enable_now;

  // Abort causes and outcome
  assign gen_enable_now = state_r == R_CONFIG && config_ready && !aborting &&
      i_sample_index != start_index_r && |i_sample_index[SAMPLE_IDX_W-1:BLOCK_SHIFT+1] &&
      guard_open;

  jsh_cal_outcome u_outcome (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (state_r == R_IDLE && i_start),
      .i_timer_clear  (gen_enable_now || phase_begin || phase_next),
      .i_running      (run_live && state_r != R_STOP && state_r != R_GEN_OFF),
      .i_committed    (committed),
      .i_finish       (run_finish),
      .i_enabled      (enabled_r),
      .i_markers_seen (s0_valid && s1_valid),
      .i_timeout      (timeout_r),
      .i_base         (base_r),
      .i_started      (started_r),
      .i_abort        (i_abort),
      .i_stop_valid   (i_stop_valid),
      .i_stop_ch      (i_stop_ch),
      .i_stop_reason  (i_stop_reason),
      .i_adc_in_reset (i_adc_in_reset),
      .i_input_lost   (i_input_lost),
      .i_overflow     (state_r == R_PHASE && phase_overflow),
      .i_start_refused(state_r == R_START && i_cmd_done && i_cmd_result != CMD_OK),
      .o_aborting     (aborting),
      .o_outcome      (o_outcome),
      .o_irq_done     (o_irq_done),
      .o_irq_abort    (o_irq_abort)
  );

  // Start block and generator phase of the batch
  assign phase_begin = state_r == R_WAIT_S0 && !aborting && s0_valid;
  assign phase_next  = state_r == R_BETWEEN && !(aborting && !query_pending_r) && settle_r == 4'd1;

  jsh_cal_batch u_batch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (state_r == R_IDLE && i_start),
      .i_begin      (phase_begin),
      .i_next       (phase_next),
      .i_run        (state_r == R_PHASE && !aborting),
      .i_window     (i_window),
      .i_count      (count_r),
      .i_s0         (s0),
      .i_latency    (latency_r),
      .i_chip_rate  (chip_rate),
      .i_carr_words (words),
      .i_member     (member_r),
      .o_batch      (o_batch),
      .o_first      (batch_first),
      .o_size       (batch_size),
      .o_slots      (batch_slots),
      .o_overflow   (phase_overflow),
      .o_done       (phase_done),
      .o_block      (batch_block),
      .o_member_chip(member_chip),
      .o_member_frac(member_frac),
      .o_carr_frac  (phase_carr_frac)
  );

  // Results and commit
  assign batch_solved = (solved & batch_slots) == batch_slots;
  assign last_batch   = int'(batch_first) + int'(batch_size) >= NUM_SLOTS;

  jsh_cal_commit #(
      .BAND(BAND)
  ) u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (state_r == R_IDLE && i_start),
      .i_live         (state_r == R_START || state_r == R_SOLVE),
      .i_request      (state_r == R_SOLVE && !aborting && batch_solved && last_batch),
      .i_commit       (state_r == R_COMMIT),
      .i_aborting     (aborting),
      .i_base         (base_r),
      .i_batch_first  (batch_first),
      .i_batch_size   (batch_size),
      .i_tic_count    (i_tic_count),
      .i_result_valid (i_result_valid),
      .i_result       (i_result),
      .o_commit_valid (o_commit_valid),
      .o_commit       (o_commit),
      .i_commit_done  (i_commit_done),
      .i_commit_result(i_commit_result),
      .o_solved       (solved),
      .o_committed    (committed),
      .o_commit_tic   (o_commit_tic)
  );

  // Generator configuration
  jsh_cal_config u_config (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (state_r == R_IDLE && i_start),
      .i_step     (state_r == R_CONFIG),
      .i_slot_cfg (i_slot_cfg),
      .i_count    (i_count),
      .i_window   (i_window),
      .i_grid20   (i_window_code[0]),
      .o_ready    (config_ready),
      .o_words    (words),
      .o_offsets  (offsets),
      .o_batch    (o_slot_batch),
      .o_chip_rate(chip_rate),
      .o_window   (o_window),
      .o_batches  (o_batches)
  );

  // Markers, interval and the late-marker guard
  assign run_finish = state_r == R_GEN_OFF && !i_gen_running &&
      (s1_valid || s1_wait_r == 9'(S1_WAIT - 1));

  jsh_cal_markers u_markers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sample_index(i_sample_index),
      .i_marker_valid(i_marker_valid),
      .i_marker_index(i_marker_index),
      .i_input_lost  (i_input_lost),
      .i_adc_in_reset(i_adc_in_reset),
      .i_clear       (state_r == R_IDLE && i_start),
      .i_armed       (run_live && state_r != R_CONFIG),
      .i_finish      (run_finish),
      .i_enabled     (enabled_r),
      .i_latency     (latency_r),
      .o_s0_valid    (s0_valid),
      .o_s0          (s0),
      .o_s1_valid    (s1_valid),
      .o_s1          (o_s1),
      .o_active      (o_cal_active),
      .o_end         (o_cal_end),
      .o_guard_open  (guard_open)
  );

  // Run sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= R_IDLE;
      base_r <= '0;
      count_r <= '0;
      window_code_r <= '0;
      half_r <= '0;
      latency_r <= '0;
      timeout_r <= '0;
      start_index_r <= '0;
      enable_r <= 1'b0;
      enabled_r <= 1'b0;
      s1_wait_r <= '0;
      member_r <= '0;
      started_r <= '0;
      cmd_pending_r <= 1'b0;
      cmd_block_r <= '0;
      settle_r <= '0;
      query_pending_r <= 1'b0;
      start_chip_r <= '0;
      start_frac_r <= '0;
      start_ready_r <= 1'b0;
      writer_r <= '0;
    end else begin
      writer_r <= i_writer_block;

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
            window_code_r <= i_window_code;
            half_r <= i_half_spacing;
            latency_r <= i_latency;
            timeout_r <= i_timeout;
            start_index_r <= i_sample_index;
            enabled_r <= 1'b0;
            started_r <= '0;
          end
        end

        // Generator configuration, then the enable. The input FIFO holds its
        // write side for some ADC cycles after a reset and drops samples there
        // without counting them, so we enable only once samples have reached
        // the core since the run was accepted, or S0 could be lost unseen, and
        // only once a late marker of an earlier run can no longer arrive. S0 of
        // 512 or more keeps the block before the first window in the ring.
        R_CONFIG: begin
          if (config_ready && aborting) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (gen_enable_now) begin
            enable_r  <= 1'b1;
            enabled_r <= 1'b1;
            state_r   <= R_WAIT_S0;
          end
        end

        R_WAIT_S0: begin
          if (aborting) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (s0_valid) begin
            state_r <= R_PHASE;
          end
        end

        R_PHASE: begin
          if (aborting) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (phase_done) begin
            state_r  <= R_START;
            member_r <= '0;
          end
        end

        // Starts in slot order, one command at a time
        R_START: begin
          if (!cmd_pending_r) begin
            if (aborting) begin
              state_r <= R_STOP;
              member_r <= '0;
              start_ready_r <= 1'b0;
            end else if (member_r < batch_size && !start_ready_r) begin
              start_ready_r <= 1'b1;
            end else if (member_r < batch_size) begin
              start_ready_r <= 1'b0;
              cmd_pending_r <= 1'b1;
              cmd_block_r   <= batch_block;
              start_chip_r  <= member_chip;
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
          if (aborting) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (batch_solved) begin
            if (last_batch) begin
              state_r <= R_COMMIT;
            end else begin
              state_r  <= R_BATCH_STOP;
              member_r <= '0;
            end
          end
        end

        // Stops of a finished batch, then the wait until the channels are idle
        R_BATCH_STOP: begin
          if (!cmd_pending_r) begin
            if (member_r >= batch_size) begin
              state_r <= aborting ? R_STOP : R_BETWEEN;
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
          if (aborting && !query_pending_r) begin
            state_r  <= R_STOP;
            member_r <= '0;
          end else if (settle_r != '0) begin
            settle_r <= settle_r - 1'b1;
            if (settle_r == 4'd1) begin
              state_r <= R_PHASE;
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
          if (i_commit_done && (i_commit_result == CMD_OK || aborting)) begin
            state_r  <= R_STOP;
            member_r <= '0;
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
          end else if (run_finish) begin
            state_r   <= R_IDLE;
            started_r <= '0;
          end else begin
            s1_wait_r <= s1_wait_r + 1'b1;
          end
        end

        default: state_r <= R_IDLE;
      endcase
    end
  end

  // Requests
  jsh_cal_requests #(
      .BAND(BAND)
  ) u_requests (
      .i_base         (base_r),
      .i_count        (count_r),
      .i_half_spacing (half_r),
      .i_cmd_pending  (cmd_pending_r),
      .i_starting     (state_r == R_START),
      .i_aborted      (state_r == R_STOP && !committed),
      .i_member       (member_r),
      .i_block        (cmd_block_r),
      .i_batch_first  (batch_first),
      .i_chip         (start_chip_r),
      .i_code_frac    (start_frac_r),
      .i_carr_frac    (phase_carr_frac),
      .i_offsets      (offsets),
      .i_query_pending(query_pending_r),
      .o_cmd_valid    (o_cmd_valid),
      .o_cmd          (o_cmd),
      .o_query_valid  (o_query_valid),
      .o_query        (o_query)
  );

  // Outputs
  assign o_gen_enable = enable_r;
  assign o_carr_words = words;
  assign o_chip_rate = chip_rate;
  assign o_cal_start = s0;
  assign o_window_code = window_code_r;
  assign o_busy = run_live;
  assign o_s1_seen = s1_valid;
  assign o_solved = solved;
  assign o_s0 = s0;
  assign o_batch_block = batch_block;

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
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  property p_cmd_held;
    @(posedge i_clk) disable iff (!past_valid) o_cmd_valid && !i_cmd_done |=> o_cmd_valid && $stable(
        o_cmd
    );
  endproperty
  a_cmd_held :
  assert property (p_cmd_held);

  property p_done_has_cmd;
    @(posedge i_clk) disable iff (!reset_done) i_cmd_done |-> o_cmd_valid;
  endproperty
  a_done_has_cmd :
  assert property (p_done_has_cmd);

  property p_query_held;
    @(posedge i_clk) disable iff (!past_valid) o_query_valid && !i_query_done |=> o_query_valid && $stable(
        o_query
    );
  endproperty
  a_query_held :
  assert property (p_query_held);

  property p_enable_off_when_idle;
    @(posedge i_clk) disable iff (!reset_done) state_r == R_IDLE |-> !enable_r;
  endproperty
  a_enable_off_when_idle :
  assert property (p_enable_off_when_idle);

  // The generator configuration changes only with the enable low
  property p_config_quiet;
    @(posedge i_clk) disable iff (!past_valid) enable_r |-> $stable(
        words
    ) && $stable(
        chip_rate
    );
  endproperty
  a_config_quiet :
  assert property (p_config_quiet);
`endif

endmodule
