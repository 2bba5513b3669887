// Symbol sync of the meander unit
//
// Each dump's prompt is normalized to 16 bits and its dot product with the
// previous prompt tells a sign change, which is counted in the bin of the
// epoch modulo 10, taken on the channel's count extended past the 32-bit wrap.
// After each compared dump the bins are walked one per step for the best and
// second count. When the minimum count, margin and ratio all hold, a channel
// out of sync declares sync, and one in sync confirms or contradicts its phase.
// The steps follow the sequencer's step counter.
module jsh_mtm_sync
  import jsh_pkg::*;
  import jsh_mtm_pkg::*;
#(
    parameter int STEP_W = 5
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_run,
    input  logic        [    STEP_W-1:0] i_step,
    input  logic signed [     ACC_W-1:0] i_prompt_i,
    input  logic signed [     ACC_W-1:0] i_prompt_q,
    input  logic        [   EPOCH_W-1:0] i_epoch,
    input  logic                         i_coasted,
    input  mtm_state_t                   i_state,
    input  mtm_cfg_t                     i_cfg,
    output phase_idx_t                   o_residue,
    output logic                         o_prev_valid,
    output logic signed [    NORM_W-1:0] o_prev_i,
    output logic signed [    NORM_W-1:0] o_prev_q,
    output hist_t       [NUM_PHASES-1:0] o_hist,
    output hist_t                        o_compared,
    output logic        [    WRAP_W-1:0] o_wraps,
    output logic                         o_epoch_high,
    output logic                         o_declare,
    output logic                         o_confirm,
    output logic                         o_contradict,
    output phase_idx_t                   o_phase,
    output logic        [   EPOCH_W-1:0] o_switch_epoch
);

  localparam int ABS_W = ACC_W;
  localparam int SHIFT_W = 4;
  localparam int PROD_W = 2 * NORM_W;

  localparam logic [STEP_W-1:0] STEP_ABS = 0;
  localparam logic [STEP_W-1:0] STEP_SHIFT = 1;
  localparam logic [STEP_W-1:0] STEP_NORM = 2;
  localparam logic [STEP_W-1:0] STEP_PRODUCT = 3;
  localparam logic [STEP_W-1:0] STEP_DOT = 4;
  localparam logic [STEP_W-1:0] STEP_COUNT = 5;
  localparam logic [STEP_W-1:0] STEP_SEARCH = 6;
  localparam logic [STEP_W-1:0] STEP_CHECK = STEP_W'(int'(STEP_SEARCH) + NUM_PHASES);
  localparam logic [STEP_W-1:0] STEP_DECIDE = STEP_CHECK + 1;
  localparam logic [STEP_W-1:0] STEP_SWITCH = STEP_DECIDE + 1;

  function automatic logic [ABS_W-1:0] magnitude(input logic signed [ACC_W-1:0] value);
    return value[ACC_W-1] ? ABS_W'(-value) : ABS_W'(value);
  endfunction

  // Prompt magnitude and epoch digit sum
  logic [ABS_W-1:0] abs_i_r;
  logic [ABS_W-1:0] abs_q_r;
  logic [6:0] digit_sum;
  logic [6:0] digit_sum_r;

  // 16 is 1 modulo 5, so the hex digit sum keeps the residue modulo 5
  always_comb begin
    digit_sum = '0;
    for (int d = 0; d < EPOCH_W / 4; d++) begin
      digit_sum = digit_sum + 7'(i_epoch[4*d+:4]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_ABS) begin
      abs_i_r <= magnitude(i_prompt_i);
      abs_q_r <= magnitude(i_prompt_q);
      digit_sum_r <= digit_sum;
    end
  end

  // Normalizing shift, wrap count and residue fold
  logic [ABS_W-1:0] abs_max;
  logic wrapped;
  logic [WRAP_W-1:0] wraps_next;
  logic [WRAP_W-1:0] wraps_r;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_r;
  logic [4:0] fold_r;

  assign abs_max = (abs_i_r > abs_q_r) ? abs_i_r : abs_q_r;

  always_comb begin
    shift = '0;
    for (int b = NORM_W - 1; b < ABS_W; b++) begin
      if (abs_max[b]) begin
        shift = SHIFT_W'(b - (NORM_W - 2));
      end
    end
  end

  // 2^32 is 1 modulo 5 and even, so each wrap adds one to the residue modulo 5
  assign wrapped = i_state.epoch_high && !i_epoch[EPOCH_W-1];
  assign wraps_next = !wrapped ? i_state.wraps : (i_state.wraps == 3'd4) ? '0 :
      i_state.wraps + 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_SHIFT) begin
      shift_r <= shift;
      wraps_r <= wraps_next;
      fold_r  <= 5'(digit_sum_r[6:4]) + 5'(digit_sum_r[3:0]);
    end
  end

  // Normalized prompt and epoch modulo 10
  logic signed [NORM_W-1:0] norm_i_r;
  logic signed [NORM_W-1:0] norm_q_r;
  logic [4:0] fold;
  logic [2:0] mod5;
  phase_idx_t residue;
  phase_idx_t residue_r;

  assign fold = fold_r + 5'(wraps_r);

  always_comb begin
    if (fold >= 5'd25) begin
      mod5 = 3'(fold - 5'd25);
    end else if (fold >= 5'd20) begin
      mod5 = 3'(fold - 5'd20);
    end else if (fold >= 5'd15) begin
      mod5 = 3'(fold - 5'd15);
    end else if (fold >= 5'd10) begin
      mod5 = 3'(fold - 5'd10);
    end else if (fold >= 5'd5) begin
      mod5 = 3'(fold - 5'd5);
    end else begin
      mod5 = 3'(fold);
    end
  end

  assign residue = (mod5[0] == i_epoch[0]) ? PHASE_IDX_W'(mod5) : PHASE_IDX_W'(mod5) + 4'd5;

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_NORM) begin
      norm_i_r  <= NORM_W'(i_prompt_i >>> shift_r);
      norm_q_r  <= NORM_W'(i_prompt_q >>> shift_r);
      residue_r <= residue;
    end
  end

  // Dot product with the previous prompt
  logic signed [PROD_W-1:0] prod_i_r;
  logic signed [PROD_W-1:0] prod_q_r;
  logic signed [PROD_W:0] dot;
  logic change_r;
  logic compare_r;
  logic compare;

  assign compare = !i_coasted && i_state.prev_valid;
  assign dot = (PROD_W + 1)'(prod_i_r) + (PROD_W + 1)'(prod_q_r);

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_PRODUCT) begin
      prod_i_r <= norm_i_r * i_state.prev_i;
      prod_q_r <= norm_q_r * i_state.prev_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      change_r  <= 1'b0;
      compare_r <= 1'b0;
    end else if (i_run && i_step == STEP_DOT) begin
      change_r  <= dot < 0;
      compare_r <= compare;
    end
  end

  // Histogram
  hist_t [NUM_PHASES-1:0] hist_r;
  hist_t compared_r;

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_COUNT) begin
      for (int b = 0; b < NUM_PHASES; b++) begin
        hist_r[b] <= (compare_r && change_r && PHASE_IDX_W'(b) == residue_r) ?
            saturating_inc(i_state.hist[b]) : i_state.hist[b];
      end
      compared_r <= compare_r ? saturating_inc(i_state.compared) : i_state.compared;
    end
  end

  // Best and second bin, one bin per step, and the count of the phase held
  hist_t best_r;
  hist_t second_r;
  hist_t held_r;
  phase_idx_t best_idx_r;
  hist_t probe;
  phase_idx_t probe_idx;
  logic searching;

  assign searching = i_step >= STEP_SEARCH && i_step < STEP_CHECK;
  assign probe_idx = PHASE_IDX_W'(i_step - STEP_SEARCH);

  always_comb begin
    probe = '0;
    for (int b = 0; b < NUM_PHASES; b++) begin
      if (PHASE_IDX_W'(b) == probe_idx) begin
        probe = hist_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && searching && probe_idx == i_state.phase) begin
      held_r <= probe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_COUNT) begin
      best_r <= '0;
      second_r <= '0;
      best_idx_r <= '0;
    end else if (i_run && searching) begin
      if (probe > best_r || probe_idx == '0) begin
        second_r <= best_r;
        best_r <= probe;
        best_idx_r <= probe_idx;
      end else if (probe > second_r) begin
        second_r <= probe;
      end
    end
  end

  // Decision
  logic min_ok_r;
  logic margin_ok_r;
  logic ratio_ok_r;
  logic held_best_r;
  logic [HIST_W+7:0] ratio_rhs;
  logic holds;
  logic declare_r;
  logic confirm_r;
  logic contradict_r;
  logic signed [5:0] edge_gap;
  logic [3:0] edge_gap_r;
  logic [EPOCH_W-1:0] switch_epoch_r;

  assign ratio_rhs = i_cfg.sync_ratio * second_r;
  assign edge_gap  = 6'(best_idx_r) + 6'sd7 - 6'(residue_r);

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_CHECK) begin
      min_ok_r    <= compared_r >= i_cfg.sync_min;
      margin_ok_r <= best_r - second_r >= HIST_W'(i_cfg.sync_margin);
      ratio_ok_r  <= (HIST_W + 8)'({best_r, 4'd0}) >= ratio_rhs;
      held_best_r <= held_r == best_r;
    end
  end

  assign holds = i_step == STEP_DECIDE && compare_r && min_ok_r && margin_ok_r && ratio_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      declare_r <= 1'b0;
      confirm_r <= 1'b0;
      contradict_r <= 1'b0;
    end else if (i_run && (i_step == STEP_ABS || i_step == STEP_DECIDE)) begin
      declare_r <= holds && !i_state.sync;
      confirm_r <= holds && i_state.sync && held_best_r;
      contradict_r <= holds && i_state.sync && !held_best_r;
    end
  end

  // In sync the only switch is a return to bit sync, two epochs ahead
  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_DECIDE) begin
      if (i_state.sync) begin
        edge_gap_r <= '0;
      end else if (edge_gap < 0) begin
        edge_gap_r <= 4'(edge_gap + 6'sd10);
      end else if (edge_gap >= 6'sd10) begin
        edge_gap_r <= 4'(edge_gap - 6'sd10);
      end else begin
        edge_gap_r <= 4'(edge_gap);
      end
    end
    if (i_run && i_step == STEP_SWITCH) begin
      switch_epoch_r <= i_epoch + EPOCH_W'(edge_gap_r) + EPOCH_W'(2);
    end
  end

  // Results
  assign o_residue = residue_r;
  assign o_prev_valid = !i_coasted;
  assign o_prev_i = norm_i_r;
  assign o_prev_q = norm_q_r;
  assign o_hist = hist_r;
  assign o_compared = compared_r;
  assign o_wraps = wraps_r;
  assign o_epoch_high = i_epoch[EPOCH_W-1];
  assign o_declare = declare_r;
  assign o_confirm = confirm_r;
  assign o_contradict = contradict_r;
  assign o_phase = best_idx_r;
  assign o_switch_epoch = switch_epoch_r;

  // Fields of the state and settings that belong to the symbol steps
  logic unused_fields;
  assign unused_fields = ^{i_state.passive, i_state.open, i_state.sum, i_state.index,
                           i_state.last_symbol, i_state.viol, i_state.shift, i_state.fill,
                           i_state.polarity, i_state.candidate, i_state.lock,
                           i_state.expect_epoch, i_state.miss, i_state.strings,
                           i_state.phase_lock, i_state.unlocked, i_state.returns,
                           i_state.return_cause, i_cfg.pattern, i_cfg.tolerance,
                           i_cfg.miss_limit, i_cfg.coh};

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;

  // Only the reset edge itself matters to these properties
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_residue_range :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_run && i_step > STEP_NORM |-> int'(residue_r) < NUM_PHASES);

  a_best_not_below_second :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_run && i_step == STEP_CHECK |-> best_r >= second_r);

  a_switch_on_symbol_end :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_run && i_step == STEP_SWITCH + 1 && declare_r |->
      switch_epoch_r - i_epoch >= 2 && switch_epoch_r - i_epoch <= 11);
`endif

endmodule
