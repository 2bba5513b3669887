// Symbols, pairing and time mark of the meander unit
//
// Once a channel is in sync, the in-phase prompts of each 10 ms symbol are
// summed and the sign of the sum is the symbol. At each complete symbol we
// count the meander violations of both pairings, shift the symbol into the
// 30-symbol window, count its mismatches against the time-mark pattern and
// run the string search and lock rules. A symbol also carries whether every
// one of its dumps had phase lock, and the count of symbols without string
// lock tells when to give the phase up. The steps follow the sequencer's step
// counter, from the residue of the sync module on.
module jsh_mtm_symbol
  import jsh_pkg::*;
  import jsh_mtm_pkg::*;
#(
    parameter int STEP_W = 5
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_run,
    input  logic        [     STEP_W-1:0] i_step,
    input  logic signed [      ACC_W-1:0] i_prompt_i,
    input  logic        [    EPOCH_W-1:0] i_epoch,
    input  logic                          i_coasted,
    input  logic                          i_phase_lock,
    input  phase_idx_t                    i_residue,
    input  mtm_state_t                    i_state,
    input  mtm_cfg_t                      i_cfg,
    output logic                          o_open,
    output logic signed [      SUM_W-1:0] o_sum,
    output logic        [SYM_INDEX_W-1:0] o_index,
    output logic                          o_last_symbol,
    output hist_t       [            1:0] o_viol,
    output logic        [   MARK_LEN-1:0] o_shift,
    output logic        [     FILL_W-1:0] o_fill,
    output logic                          o_polarity,
    output logic                          o_candidate,
    output logic                          o_lock,
    output logic        [    EPOCH_W-1:0] o_expect_epoch,
    output logic        [     MISS_W-1:0] o_miss,
    output logic        [    EPOCH_W-1:0] o_strings,
    output logic                          o_phase_lock,
    output logic        [ UNLOCKED_W-1:0] o_unlocked,
    output logic                          o_limit,
    output logic                          o_complete,
    output logic                          o_accepted,
    output sym_entry_t                    o_entry
);

  localparam logic [STEP_W-1:0] STEP_POSITION = 3;
  localparam logic [STEP_W-1:0] STEP_SUM = 4;
  localparam logic [STEP_W-1:0] STEP_DECIDE = 5;
  localparam logic [STEP_W-1:0] STEP_GROUPS = 6;
  localparam logic [STEP_W-1:0] STEP_ERRORS = 7;
  localparam logic [STEP_W-1:0] STEP_FOUND = 8;
  localparam logic [STEP_W-1:0] STEP_EXPECT = 9;
  localparam logic [STEP_W-1:0] STEP_LOCK = 10;
  localparam logic [STEP_W-1:0] STEP_ENTRY = 11;

  localparam int GROUP = 5;
  localparam int NUM_GROUPS = MARK_LEN / GROUP;
  localparam logic [FILL_W-1:0] FULL = FILL_W'(MARK_LEN);

  // Position inside the symbol
  logic signed [5:0] position_diff;
  phase_idx_t position_r;
  logic live_r;

  assign position_diff = 6'(i_residue) - 6'(i_state.phase);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else if (i_run && i_step == STEP_POSITION) begin
      live_r <= i_state.sync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_POSITION) begin
      position_r <= (position_diff < 0) ? 4'(position_diff + 6'sd10) : 4'(position_diff);
    end
  end

  // Symbol sum and phase lock
  logic signed [SUM_W-1:0] addend;
  logic signed [SUM_W-1:0] sum_r;
  logic phase_lock_r;
  logic open_r;
  logic complete_r;

  assign addend = i_coasted ? '0 : SUM_W'(i_prompt_i);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      complete_r <= 1'b0;
    end else if (i_run && (i_step == STEP_POSITION || i_step == STEP_SUM)) begin
      open_r <= i_state.open;
      complete_r <= 1'b0;
      if (i_step == STEP_SUM && live_r) begin
        if (position_r == '0) begin
          open_r <= 1'b1;
        end else if (position_r == 4'd9) begin
          open_r <= 1'b0;
          complete_r <= i_state.open;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_SUM) begin
      sum_r <= i_state.sum;
      phase_lock_r <= i_state.phase_lock;
      if (live_r) begin
        if (position_r == '0) begin
          sum_r <= addend;
          phase_lock_r <= i_phase_lock;
        end else if (i_state.open) begin
          sum_r <= i_state.sum + addend;
          phase_lock_r <= i_state.phase_lock && i_phase_lock;
        end
      end
    end
  end

  // Symbol decision, violations and window
  logic symbol_r;
  hist_t [1:0] viol_r;
  logic [MARK_LEN-1:0] shift_r;
  logic [FILL_W-1:0] fill_r;
  logic parity;

  assign parity = i_state.index[0];

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_DECIDE) begin
      symbol_r <= sum_r < 0;
      viol_r   <= i_state.viol;
      shift_r  <= i_state.shift;
      fill_r   <= i_state.fill;
      if (complete_r) begin
        if (i_state.fill != '0 && (sum_r < 0) == i_state.last_symbol) begin
          viol_r[parity] <= saturating_inc(i_state.viol[parity]);
        end
        shift_r <= {i_state.shift[MARK_LEN-2:0], sum_r < 0};
        fill_r  <= (i_state.fill == FULL) ? FULL : i_state.fill + 1'b1;
      end
    end
  end

  // Mismatches against the pattern, in two steps
  logic [MARK_LEN-1:0] mismatch;
  logic [NUM_GROUPS-1:0][2:0] group_r;
  logic [4:0] errors_r;
  logic [4:0] errors;

  assign mismatch = shift_r ^ i_cfg.pattern;

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_GROUPS) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_r[g] <= 3'(mismatch[GROUP*g]) + 3'(mismatch[GROUP*g+1]) + 3'(mismatch[GROUP*g+2]) +
            3'(mismatch[GROUP*g+3]) + 3'(mismatch[GROUP*g+4]);
      end
    end
  end

  always_comb begin
    errors = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      errors = errors + 5'(group_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_ERRORS) begin
      errors_r <= errors;
    end
  end

  // Mark found in either polarity
  logic found_r;
  logic found_polarity_r;
  logic found_plain;
  logic found_inverted;

  assign found_plain = errors_r <= i_cfg.tolerance;
  assign found_inverted = 5'(MARK_LEN) - errors_r <= i_cfg.tolerance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r <= 1'b0;
      found_polarity_r <= 1'b0;
    end else if (i_run && i_step == STEP_FOUND) begin
      found_r <= complete_r && fill_r == FULL && (found_plain || found_inverted);
      found_polarity_r <= !found_plain;
    end
  end

  // Expected place of the next mark
  logic at_expected_r;
  logic [EPOCH_W-1:0] next_expect_r;
  logic [MISS_W-1:0] miss_next_r;
  logic miss_out_r;
  logic [MISS_W-1:0] miss_limit;

  assign miss_limit = (i_cfg.miss_limit == '0) ? MISS_W'(1) : i_cfg.miss_limit;

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_EXPECT) begin
      at_expected_r <= complete_r && i_epoch == i_state.expect_epoch;
      next_expect_r <= i_epoch + EPOCH_W'(STRING_EPOCHS);
      miss_next_r <= i_state.miss + 1'b1;
      miss_out_r <= i_state.miss + 1'b1 >= miss_limit;
    end
  end

  // Search and lock
  logic polarity_r;
  logic candidate_r;
  logic lock_r;
  logic [EPOCH_W-1:0] expect_r;
  logic [MISS_W-1:0] miss_r;
  logic accepted_r;
  logic same_polarity;

  assign same_polarity = found_polarity_r == i_state.polarity;

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_LOCK) begin
      polarity_r <= i_state.polarity;
      candidate_r <= i_state.candidate;
      lock_r <= i_state.lock;
      expect_r <= i_state.expect_epoch;
      miss_r <= i_state.miss;
      accepted_r <= 1'b0;
      if (i_state.lock) begin
        if (at_expected_r) begin
          if (found_r && same_polarity) begin
            accepted_r <= 1'b1;
            expect_r <= next_expect_r;
            miss_r <= '0;
          end else if (miss_out_r) begin
            lock_r <= 1'b0;
            candidate_r <= 1'b0;
            miss_r <= '0;
          end else begin
            expect_r <= next_expect_r;
            miss_r   <= miss_next_r;
          end
        end
      end else if (found_r) begin
        accepted_r <= 1'b1;
        candidate_r <= 1'b1;
        expect_r <= next_expect_r;
        miss_r <= '0;
        if (i_state.candidate && at_expected_r && same_polarity) begin
          lock_r <= 1'b1;
        end else begin
          polarity_r <= found_polarity_r;
        end
      end else if (i_state.candidate && at_expected_r) begin
        candidate_r <= 1'b0;
      end
    end
  end

  // Pairing, FIFO entry and counts
  logic [UNLOCKED_W-1:0] unlocked_r;
  logic limit_r;
  logic pairing_decided;
  logic pairing;
  sym_entry_t entry_r;
  logic [SYM_INDEX_W-1:0] index_r;
  logic last_symbol_r;
  logic [EPOCH_W-1:0] strings_r;
  logic entry_valid_r;

  assign pairing_decided = viol_r[0] != viol_r[1];
  assign pairing = viol_r[1] < viol_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
      limit_r <= 1'b0;
    end else if (i_run && (i_step == STEP_POSITION || i_step == STEP_ENTRY)) begin
      entry_valid_r <= i_step == STEP_ENTRY && complete_r;
      limit_r <= i_step == STEP_ENTRY && complete_r && !lock_r && !accepted_r &&
          i_state.unlocked >= UNLOCKED_W'(UNLOCKED_LIMIT - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_step == STEP_ENTRY) begin
      entry_r <= '0;
      entry_r.valid <= 1'b1;
      entry_r.lock <= lock_r;
      entry_r.phase_lock <= phase_lock_r;
      entry_r.symbol <= symbol_r ^ polarity_r;
      entry_r.index <= i_state.index;
      if (pairing_decided && i_state.index[0] == pairing) begin
        entry_r.bit_valid <= 1'b1;
        entry_r.bit_value <= i_state.last_symbol ^ polarity_r;
      end
      index_r <= complete_r ? i_state.index + 1'b1 : i_state.index;
      last_symbol_r <= complete_r ? symbol_r : i_state.last_symbol;
      strings_r <= accepted_r ? i_state.strings + 1'b1 : i_state.strings;
      unlocked_r <= i_state.unlocked;
      if (complete_r) begin
        if (lock_r) begin
          unlocked_r <= '0;
        end else if (i_state.unlocked != UNLOCKED_W'(UNLOCKED_LIMIT)) begin
          unlocked_r <= i_state.unlocked + 1'b1;
        end
      end
    end
  end

  // Results
  assign o_open = open_r;
  assign o_sum = sum_r;
  assign o_index = index_r;
  assign o_last_symbol = last_symbol_r;
  assign o_viol = viol_r;
  assign o_shift = shift_r;
  assign o_fill = fill_r;
  assign o_polarity = polarity_r;
  assign o_candidate = candidate_r;
  assign o_lock = lock_r;
  assign o_expect_epoch = expect_r;
  assign o_miss = miss_r;
  assign o_strings = strings_r;
  assign o_phase_lock = phase_lock_r;
  assign o_unlocked = unlocked_r;
  assign o_limit = limit_r;
  assign o_complete = entry_valid_r;
  assign o_accepted = accepted_r;
  assign o_entry = entry_r;

  // Fields of the state and settings that belong to the sync steps
  logic unused_fields;
  assign unused_fields = ^{i_state.passive, i_state.prev_valid, i_state.prev_i, i_state.prev_q,
                           i_state.hist, i_state.compared, i_state.wraps, i_state.epoch_high,
                           i_state.returns, i_state.return_cause, i_cfg.sync_min,
                           i_cfg.sync_margin, i_cfg.sync_ratio, i_cfg.coh};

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

  a_found_needs_symbol :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_run && i_step == STEP_LOCK && found_r |-> complete_r);

  a_accept_needs_found :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_run && i_step == STEP_ENTRY && accepted_r |-> found_r);

  a_lock_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_run && i_step == STEP_ENTRY && lock_r |-> candidate_r);
`endif

endmodule
