// TIC sequence of one band
//
// TIC k falls on sample base + k x period. We keep the sample of the next TIC
// not yet counted and add the period at each count, and a stopped sequence
// counts on up to the index of its last enabled cycle. The lanes are shown the
// one TIC of a sequence in the blocks they still run, and the last TIC passed
// before the latest restart. A second sequence follows the band's tap and
// takes the notch flag and the blanked count of each TIC there, from a short
// history of the tapped flags when the tap has passed a new base already.
module jsh_tic_gen
  import jsh_pkg::*;
#(
    parameter int NOTCH_FLAGS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_enable,
    input logic         i_start,
    input sidx_t        i_base,
    input logic  [31:0] i_period,
    input sidx_t        i_sample_index,

    // Samples leaving the band's cascade, and per TIC (by the low bits of its
    // number) the notch flag and the flagged samples since the previous TIC
    input  logic                                       i_tap_valid,
    input  sidx_t                                      i_tap_index,
    input  logic                                       i_tap_notched,
    input  logic                                       i_tap_flag,
    output logic  [NOTCH_FLAGS-1:0]                    o_notched,
    output logic  [ BLANK_TICS-1:0][BLANK_TOTAL_W-1:0] o_blanked,
    output logic  [  TIC_NUM_W-1:0]                    o_blank_steps,

    // Notch flag of the last TIC counted before the latest restart, once the
    // restart has taken effect at the tap, and that TIC's sample
    output logic  o_earlier_valid,
    output logic  o_earlier_notched,
    output sidx_t o_earlier_sample,

    // TIC header request, taken when the band's record slot is free. Busy
    // while a header of the band is parked or being built.
    input  logic                  i_slot_free,
    input  logic                  i_header_busy,
    output logic                  o_pass,
    output logic  [TIC_NUM_W-1:0] o_pass_num,
    output sidx_t                 o_pass_sample,

    // Restart checks, registered: a passed TIC still to count or the earlier
    // entry taken, and i_base in or below the block of a TIC passed by any
    // sequence
    output logic o_restart_busy,
    output logic o_base_passed,

    output tic_next_t                 o_tic_next,
    output logic      [TIC_NUM_W-1:0] o_count
);

  localparam int GUARD_BLOCKS = RING_BLOCKS;

  logic      [TIC_NUM_W-1:0] count_r;
  logic      [TIC_NUM_W-1:0] prev_num_r;
  logic      [         31:0] period_r;
  sidx_t                     seq_index_r;
  sidx_t                     pass_index;
  logic                      pass_now;
  sidx_t                     next_r;
  sidx_t                     prev_r;
  block_t                    prev_guard_r;
  logic                      has_prev_r;
  logic                      passed_r;
  logic                      settle_r;
  logic                      advance;
  tic_next_t                 tic_next_r;
  logic                      restart_pending_r;

  // Index the sequence has reached: the sample index while enabled, and the
  // index of the last enabled cycle once stopped
  assign pass_index = i_enable ? i_sample_index : seq_index_r;
  assign pass_now = !i_start && (pass_index > next_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_index_r <= '0;
    end else if (i_enable) begin
      seq_index_r <= i_sample_index;
    end
  end

  // The pass flag is one cycle old, so after an advance we skip one cycle in
  // which it still compares against the old TIC sample. A TIC of a new
  // sequence is not taken before the restart has reached the tap, because
  // its header would be counted against the old sequence.
  assign advance = passed_r && !settle_r && i_slot_free && !restart_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      prev_num_r <= '0;
      period_r <= '0;
      next_r <= '0;
      prev_r <= '0;
      prev_guard_r <= '0;
      has_prev_r <= 1'b0;
      passed_r <= 1'b0;
      settle_r <= 1'b0;
    end else if (i_start) begin
      count_r <= '0;
      period_r <= i_period;
      next_r <= i_base;
      has_prev_r <= 1'b0;
      passed_r <= 1'b0;
      settle_r <= 1'b1;
    end else begin
      passed_r <= pass_now;
      settle_r <= advance;
      if (advance) begin
        count_r <= count_r + 1'b1;
        prev_num_r <= count_r;
        prev_r <= next_r;
        prev_guard_r <= block_of(next_r) + BLOCK_W'(GUARD_BLOCKS);
        next_r <= next_r + SAMPLE_IDX_W'(period_r);
        has_prev_r <= 1'b1;
      end
    end
  end

  assign o_pass = advance;
  assign o_pass_num = count_r;
  assign o_pass_sample = next_r;
  assign o_count = count_r;

  // Lane view: the passed TIC while its block is within the ring, else the
  // next. The guard block and the passed TIC's number are kept in registers,
  // so that synthesis puts no adder behind the compare and the 80-bit select.
  // The block of the sample index is registered as well, so the view follows
  // the index two cycles late, which the lanes allow because they only need
  // it within a block's time. A passed TIC stays in view when the TIC is
  // disabled, counted or not, and a restart moves the last one to the earlier
  // entry, because lanes that lag may still have to run its block.
  logic                   near_prev;
  block_t                 index_block_r;
  logic                   has_earlier_r;
  logic   [TIC_NUM_W-1:0] earlier_num_r;
  sidx_t                  earlier_r;
  block_t                 earlier_guard_r;

  assign near_prev = has_prev_r && (prev_guard_r >= index_block_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_earlier_r <= 1'b0;
      earlier_num_r <= '0;
      earlier_r <= '0;
      earlier_guard_r <= '0;
    end else if (i_start && has_prev_r) begin
      has_earlier_r <= 1'b1;
      earlier_num_r <= prev_num_r;
      earlier_r <= prev_r;
      earlier_guard_r <= prev_guard_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_block_r <= '0;
      tic_next_r <= '0;
    end else begin
      index_block_r <= block_of(i_sample_index);
      tic_next_r.current.valid <= near_prev || (i_enable && !i_start) || pass_now;
      tic_next_r.current.num <= near_prev ? prev_num_r : count_r;
      tic_next_r.current.sample <= near_prev ? prev_r : next_r;
      tic_next_r.earlier.valid <= has_earlier_r && (earlier_guard_r >= index_block_r);
      tic_next_r.earlier.num <= earlier_num_r;
      tic_next_r.earlier.sample <= earlier_r;
    end
  end

  assign o_tic_next = tic_next_r;

  // Restart checks. A restart waits until every passed TIC is counted, and
  // may move the last one aside only while the earlier entry is free. A new
  // base must lie above the block of the last TIC counted and of the first
  // one still to count; one above those while TICs are still to count gets
  // BUSY. Both are registered for the window's decode, and a TIC passed in
  // this cycle is compared as the next TIC, because the last block only takes
  // it at the edge.
  logic   last_valid_r;
  block_t last_block_r;
  block_t base_block;
  logic   restart_busy_r;
  logic   base_passed_r;

  assign base_block = block_of(i_base);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      last_block_r <= '0;
    end else if (pass_now) begin
      last_valid_r <= 1'b1;
      last_block_r <= block_of(next_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_busy_r <= 1'b0;
      base_passed_r  <= 1'b0;
    end else begin
      restart_busy_r <= pass_now || (has_prev_r && has_earlier_r && (earlier_guard_r >= block_of(i_sample_index)));
      base_passed_r <= (last_valid_r && (base_block <= last_block_r)) || (pass_now && (base_block <= block_of(next_r)));
    end
  end

  assign o_restart_busy = restart_busy_r;
  assign o_base_passed  = base_passed_r;

  // Tap sequence. It follows the tap, which is behind the sample index, and
  // takes the notch flag of the first sample at or above each TIC sample and
  // the flagged samples before it. It steps once a cycle, so a tapped sample
  // settles up to four TICs before the next one comes. It also runs on after
  // the TIC is disabled until it has counted every TIC passed, because the
  // former holds a TIC header until then.
  localparam int FLAG_W = $clog2(NOTCH_FLAGS);
  localparam int BLANK_SLOT_W = $clog2(BLANK_TICS);

  sidx_t                                        flag_next_r;
  logic  [    TIC_NUM_W-1:0]                    steps_r;
  logic  [  NOTCH_FLAGS-1:0]                    notched_r;
  logic                                         tap_seen_r;
  sidx_t                                        tap_index_r;
  logic                                         tap_notched_r;
  logic                                         tap_flag_r;
  logic  [BLANK_TOTAL_W-1:0]                    tap_before_r;
  logic  [BLANK_TOTAL_W-1:0]                    step_before_r;
  logic  [   BLANK_TICS-1:0][BLANK_TOTAL_W-1:0] blanked_r;
  logic                                         flag_step;
  logic                                         first_r;
  logic                                         tap_reached;
  logic                                         use_base;
  logic  [BLANK_TOTAL_W-1:0]                    step_sum;
  logic                                         step_notched;
  sidx_t                                        restart_base_r;
  logic  [    TIC_NUM_W-1:0]                    restart_target_r;
  logic                                         restart_now;
  logic                                         step_wanted;
  logic                                         earlier_valid_r;
  logic                                         earlier_notched_r;
  logic                                         base_watch_r;
  logic                                         base_taken_r;
  logic  [BLANK_TOTAL_W-1:0]                    base_sum_r;
  logic                                         base_notched_r;

  // A restart waits until the TICs passed before it are counted and their
  // headers built, since a header of the old sequence takes its count from
  // the step count that the restart sets back to 0
  assign restart_now = restart_pending_r && !i_start && (steps_r >= restart_target_r) && !i_header_busy;

  // A stopped sequence steps every TIC it passed as the tap reaches it, not
  // as it is counted. Several TICs passed in one jump are counted one header
  // at a time, and by then the tap has moved on past flagged samples that
  // belong to the TICs after them.
  assign step_wanted = restart_pending_r ? (steps_r < restart_target_r) :
      ((i_enable && !i_start) || (flag_next_r < seq_index_r));

  // TIC 0 of a new sequence takes what was found for its base. While we
  // still watch for the base, the tap itself gives the same. That also serves
  // a TIC 0 of the old sequence that still waits when the next enable takes
  // the watch, because the old base lies below the new one.
  assign tap_reached = tap_seen_r && (tap_index_r >= flag_next_r);
  assign use_base = first_r && base_taken_r;
  assign flag_step = step_wanted && (use_base || ((!first_r || base_watch_r) && tap_reached));
  assign step_sum = use_base ? base_sum_r : tap_before_r;
  assign step_notched = use_base ? base_notched_r : tap_notched_r;

  // Flagged tapped samples before the held one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_seen_r <= 1'b0;
      tap_index_r <= '0;
      tap_notched_r <= 1'b0;
      tap_flag_r <= 1'b0;
      tap_before_r <= '0;
    end else if (i_tap_valid) begin
      tap_seen_r <= 1'b1;
      tap_index_r <= i_tap_index;
      tap_notched_r <= i_tap_notched;
      tap_flag_r <= i_tap_flag;
      tap_before_r <= tap_before_r + BLANK_TOTAL_W'(tap_flag_r);
    end
  end

  // History of the tapped flags, newest first: entry k holds the sample k + 1
  // below the held one. It has no reset, because an entry is only read once
  // a sample has been shifted into it.
  localparam int HISTORY = 320;
  localparam int GROUP = 32;
  localparam int GROUPS = HISTORY / GROUP;
  localparam int DEPTH_W = $clog2(HISTORY);
  localparam int GROUP_COUNT_W = $clog2(GROUP) + 1;
  localparam int TOTAL_W = $clog2(HISTORY + 1);

  logic [HISTORY-1:0] history_flag_r;
  logic [HISTORY-1:0] history_notched_r;

  always_ff @(posedge i_clk) begin
    if (i_tap_valid) begin
      history_flag_r <= {history_flag_r[HISTORY-2:0], tap_flag_r};
      history_notched_r <= {history_notched_r[HISTORY-2:0], tap_notched_r};
    end
  end

  // Sum of up to GROUP terms in a balanced tree
  function automatic logic [TOTAL_W-1:0] tree_sum(input logic [GROUP-1:0][TOTAL_W-1:0] terms);
    logic [GROUP-1:0][TOTAL_W-1:0] sum;
    sum = terms;
    for (int width = 1; width < GROUP; width *= 2) begin
      for (int k = 0; k + width < GROUP; k += 2 * width) sum[k] = sum[k] + sum[k+width];
    end
    return sum[0];
  endfunction

  // Count and notch flag at the base of a new sequence, taken from the
  // enable on, so that a restart that waits for the old headers misses
  // nothing. While the tap is below the base we watch for the first tapped
  // sample at or above it. When the tap has passed the base already, the
  // flagged history entries from the base up are taken off the running count
  // in three stages: group counts, their total, the difference.
  sidx_t                                                     tap_index_next;
  logic                                                      base_passed;
  sidx_t                                                     base_behind;
  logic  [              2:0]                                 lookup_r;
  logic  [      DEPTH_W-1:0]                                 behind_r;
  logic  [      HISTORY-1:0]                                 lookup_mask;
  logic  [       GROUPS-1:0][GROUP_COUNT_W-1:0]              group_count_r;
  logic  [      TOTAL_W-1:0]                                 lookup_total_r;
  logic  [BLANK_TOTAL_W-1:0]                                 lookup_sum_r;
  logic                                                      lookup_notched_r;
  logic  [   2**DEPTH_W-1:0]                                 notched_padded;
  logic  [       GROUPS-1:0][        GROUP-1:0][TOTAL_W-1:0] group_terms;
  logic  [        GROUP-1:0][      TOTAL_W-1:0]              total_terms;

  assign tap_index_next = i_tap_valid ? i_tap_index : tap_index_r;
  assign base_passed = (tap_seen_r || i_tap_valid) && (tap_index_next > i_base);
  assign base_behind = tap_index_next - i_base - 1'b1;

  always_comb begin
    for (int entry = 0; entry < HISTORY; entry++) lookup_mask[entry] = DEPTH_W'(entry) <= behind_r;
    for (int group = 0; group < GROUPS; group++) begin
      for (int k = 0; k < GROUP; k++) begin
        group_terms[group][k] = TOTAL_W'(history_flag_r[group*GROUP+k] & lookup_mask[group*GROUP+k]);
      end
    end
    total_terms = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total_terms[group] = TOTAL_W'(group_count_r[group]);
    end
  end

  assign notched_padded = (2 ** DEPTH_W)'(history_notched_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r <= '0;
      behind_r <= '0;
      group_count_r <= '0;
      lookup_total_r <= '0;
      lookup_sum_r <= '0;
      lookup_notched_r <= 1'b0;
    end else begin
      lookup_r <= {lookup_r[1:0], i_start && base_passed};
      if (i_start) behind_r <= base_behind[DEPTH_W-1:0];
      if (lookup_r[0]) begin
        for (int group = 0; group < GROUPS; group++) begin
          group_count_r[group] <= GROUP_COUNT_W'(tree_sum(group_terms[group]));
        end
        lookup_sum_r <= tap_before_r;
        lookup_notched_r <= notched_padded[behind_r];
      end
      if (lookup_r[1]) lookup_total_r <= tree_sum(total_terms);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_watch_r <= 1'b0;
      base_taken_r <= 1'b0;
      base_sum_r <= '0;
      base_notched_r <= 1'b0;
    end else if (i_start) begin
      base_watch_r <= !base_passed;
      base_taken_r <= 1'b0;
    end else if (base_watch_r && tap_seen_r && (tap_index_r >= restart_base_r)) begin
      base_watch_r <= 1'b0;
      base_taken_r <= 1'b1;
      base_sum_r <= tap_before_r;
      base_notched_r <= tap_notched_r;
    end else if (lookup_r[2]) begin
      base_taken_r <= 1'b1;
      base_sum_r <= lookup_sum_r - BLANK_TOTAL_W'(lookup_total_r);
      base_notched_r <= lookup_notched_r;
    end
  end

  // A restart keeps the count at the last step, so the first TIC after it
  // counts from the last TIC before it. Its TIC 0 takes the count and flag
  // found for the base. The period is the new one from the enable on, while
  // the old sequence may still have a step to go. That step is harmless,
  // because a restart is only taken with every old TIC counted, so at most the
  // last one is left, and the position it computes is replaced at the restart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_next_r <= '0;
      steps_r <= '0;
      notched_r <= '0;
      step_before_r <= '0;
      blanked_r <= '0;
      first_r <= 1'b0;
    end else if (restart_now) begin
      flag_next_r <= restart_base_r;
      steps_r <= '0;
      first_r <= 1'b1;
    end else if (flag_step) begin
      notched_r[steps_r[FLAG_W-1:0]] <= step_notched;
      blanked_r[steps_r[BLANK_SLOT_W-1:0]] <= step_sum - step_before_r;
      step_before_r <= step_sum;
      steps_r <= steps_r + 1'b1;
      flag_next_r <= flag_next_r + SAMPLE_IDX_W'(period_r);
      first_r <= 1'b0;
    end
  end

  // A second restart before the first has taken effect only moves the base
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_pending_r <= 1'b0;
      restart_base_r <= '0;
      restart_target_r <= '0;
    end else begin
      restart_pending_r <= i_start || (restart_pending_r && !restart_now);
      if (i_start) begin
        restart_base_r <= i_base;
        if (!restart_pending_r) restart_target_r <= count_r;
      end
    end
  end

  // Notch flag of the old sequence's last TIC. Its table entry is written
  // again by the new sequence, while lanes that lag may still latch that TIC.
  // The flag is kept from the restart at the tap until the next restart.
  logic earlier_drop;
  logic earlier_take;

  assign earlier_drop = i_start && has_prev_r;
  assign earlier_take = restart_now && (restart_target_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      earlier_valid_r   <= 1'b0;
      earlier_notched_r <= 1'b0;
    end else begin
      earlier_valid_r <= !earlier_drop && (earlier_valid_r || earlier_take);
      if (earlier_take && !earlier_drop)
        earlier_notched_r <= notched_r[FLAG_W'(restart_target_r-1'b1)];
    end
  end

  assign o_notched = notched_r;
  assign o_blanked = blanked_r;
  assign o_blank_steps = steps_r;
  assign o_earlier_valid = earlier_valid_r;
  assign o_earlier_notched = earlier_notched_r;
  assign o_earlier_sample = earlier_r;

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

  property p_period_floor;
    @(posedge i_clk) disable iff (!reset_done)
      (i_enable && !i_start) || advance || flag_step |-> period_r >= 32'((GUARD_BLOCKS + 1) * BLOCK_SAMPLES);
  endproperty
  a_period_floor :
  assert property (p_period_floor);

  // A TIC passed is never dropped. Once stopped, the sequence counts on up to
  // the index it was stopped at, and the window refuses a restart until then.
  property p_passed_counted;
    @(posedge i_clk) disable iff (!reset_done) i_start |-> seq_index_r <= next_r;
  endproperty
  a_passed_counted :
  assert property (p_passed_counted);

  // The tap sequence is at most one TIC behind the count, because a TIC is
  // taken only once the header before it has its blanked count
  property p_tap_one_behind;
    @(posedge i_clk) disable iff (!reset_done)
      {1'b0, restart_pending_r ? restart_target_r : count_r} <= {1'b0, steps_r} + 1'b1;
  endproperty
  a_tap_one_behind :
  assert property (p_tap_one_behind);

  property p_prev_num;
    @(posedge i_clk) disable iff (!reset_done) has_prev_r |-> prev_num_r == count_r - 1'b1;
  endproperty
  a_prev_num :
  assert property (p_prev_num);

  property p_pass_after_sample;
    @(posedge i_clk) disable iff (!reset_done) o_pass |-> i_sample_index > o_pass_sample;
  endproperty
  a_pass_after_sample :
  assert property (p_pass_after_sample);

  // The earlier TIC the former matches is the one the restart moved out of
  // the current sequence
  property p_earlier_kept;
    @(posedge i_clk) disable iff (!reset_done) earlier_valid_r |-> has_earlier_r;
  endproperty
  a_earlier_kept :
  assert property (p_earlier_kept);

  property p_no_pass_before_restart;
    @(posedge i_clk) disable iff (!reset_done) o_pass |-> !restart_pending_r;
  endproperty
  a_no_pass_before_restart :
  assert property (p_no_pass_before_restart);

  // Tapped samples come in index order, behind the sample index
  property p_tap_order;
    @(posedge i_clk) disable iff (!reset_done)
      i_tap_valid |-> (i_tap_index < i_sample_index) && (!tap_seen_r || i_tap_index > tap_index_r);
  endproperty
  a_tap_order :
  assert property (p_tap_order);

  // Worst case behind the tap at an enable: a base at the start of block W
  // with 38 samples between the held one and the next written (seven in the
  // word buffer, four words queued), and one sample each in the two cycles
  // from the check to the history read, so 295 entries of the 320
  property p_history_depth;
    @(posedge i_clk) disable iff (!reset_done) i_start && base_passed |-> base_behind < SAMPLE_IDX_W'(HISTORY);
  endproperty
  a_history_depth :
  assert property (p_history_depth);

  // Entries read lie on consecutive indices, which the TIC_CTRL check
  // ensures by refusing a base below the latest jump of the index
  int unsigned tap_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tap_run <= 0;
    else if (i_tap_valid)
      tap_run <= (tap_seen_r && (i_tap_index == tap_index_r + 1'b1)) ? tap_run + 1 : 0;
  end

  property p_history_consecutive;
    @(posedge i_clk) disable iff (!reset_done) lookup_r[0] |-> int'(behind_r) < tap_run;
  endproperty
  a_history_consecutive :
  assert property (p_history_consecutive);

  // Enables are register writes several cycles apart, so a lookup is never
  // cut short by the next one
  property p_lookup_alone;
    @(posedge i_clk) disable iff (!reset_done) i_start |-> lookup_r == '0;
  endproperty
  a_lookup_alone :
  assert property (p_lookup_alone);

  // An old TIC 0 still waiting for its count at the next enable has not been
  // reached by the tap, so neither has the new base, and the watch serves both
  property p_old_first_watched;
    @(posedge i_clk) disable iff (!reset_done) i_start && first_r && (steps_r < count_r) |-> !base_passed;
  endproperty
  a_old_first_watched :
  assert property (p_old_first_watched);
`endif

endmodule
