// Snapshot capture: tap of one band into a beat buffer and write bursts on ID 0
//
// We wait for the start sample on the band's tap, pack eight samples into a
// beat and push every beat into a 512-beat buffer. Every eight sample beats
// are followed by a beat with the blank flags of their 64 samples, and the
// last group is filled up with zero beats. A burst address goes out only when
// all its beats are in the buffer, so accepted bursts never wait for samples,
// and after an abort we still send them and collect their responses.
module jsh_acq_capture
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_start,
    input cap_cmd_t i_cmd,
    input logic     i_abort,

    // Taps and time base of every band
    input logic    [NUM_BANDS-1:0]            i_tap_valid,
    input sample_t [NUM_BANDS-1:0]            i_tap_sample,
    input logic    [NUM_BANDS-1:0]            i_tap_flag,
    input sidx_t   [NUM_BANDS-1:0]            i_tap_index,
    input logic    [NUM_BANDS-1:0][GEN_W-1:0] i_timebase_gen,

    // Write source
    output logic                      o_aw_valid,
    output axi_req_t                  o_aw,
    input  logic                      i_aw_ready,
    output logic                      o_w_valid,
    output logic     [AXI_DATA_W-1:0] o_w_data,
    output logic                      o_w_last,
    input  logic                      i_w_ready,
    input  logic                      i_b_valid,
    input  logic     [           1:0] i_b_resp,

    // Status
    output cap_state_e                  o_state,
    output logic                        o_draining,
    output logic                        o_waiting,
    output cap_cause_e                  o_cause,
    output logic       [REG_DATA_W-1:0] o_count,
    output logic                        o_irq_done,
    output logic                        o_irq_error
);

  localparam int BUFFER_BEATS = 512;
  localparam int BURST_BEATS = 16;
  localparam int BEAT_W = SNAP_BEAT_W;
  localparam int BURST_W = BEAT_W - 4 + 1;
  localparam int FILL_W = 3;
  localparam int GROUP_BEATS = SNAP_GROUP_BEATS;
  localparam int GROUP_SAMPLES = SNAP_GROUP_SAMPLES;
  localparam int GROUP_IDX_W = $clog2(GROUP_BEATS);
  localparam int PAD_W = GROUP_IDX_W + 1;
  localparam int COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [1:0] {
    TAKE_IDLE = 2'd0,
    TAKE_WAIT = 2'd1,
    TAKE_RUN  = 2'd2,
    TAKE_DONE = 2'd3
  } take_e;

  // Command
  logic    [    BAND_W-1:0] band_r;
  logic    [ CAP_LEN_W-1:0] len_r;
  sidx_t                    next_index_r;
  logic    [AXI_ADDR_W-1:0] addr_r;
  logic    [     GEN_W-1:0] gen_r;
  logic    [    BEAT_W-1:0] total_beats_r;

  // Tap of the selected band, registered. The generation steps one cycle
  // after the tap of a sample that follows a gap, so we compare the live
  // generation against the registered tap and both events land in one cycle.
  logic                     tap_valid_r;
  sample_t                  tap_sample_r;
  logic                     tap_flag_r;
  sidx_t                    tap_index_r;
  logic    [    BAND_W-1:0] tap_band;
  logic    [     GEN_W-1:0] live_gen;

  assign tap_band = i_start ? i_cmd.band : band_r;

  always_comb begin
    live_gen = i_timebase_gen[0];
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (band_r == BAND_W'(band)) begin
        live_gen = i_timebase_gen[band];
      end
    end
  end

  logic [GEN_W-1:0] start_gen;

  always_comb begin
    start_gen = i_timebase_gen[0];
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (i_cmd.band == BAND_W'(band)) begin
        start_gen = i_timebase_gen[band];
      end
    end
  end

  // Every band's tap index is compared with the next index as the tap is
  // registered, against every value the next index can take in the same
  // edge, and only the results are selected by band. That keeps the wide
  // comparison off the abort and buffer logic behind it and the band select
  // off the comparison.
  sidx_t                 next_plus_r;
  logic                  advance;
  logic                  tap_at_next_r;
  logic                  tap_at_least_r;
  logic  [NUM_BANDS-1:0] at_next;
  logic  [NUM_BANDS-1:0] at_least;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_compare
    logic equal_start;
    logic equal_plus;
    logic equal_next;
    logic least_start;
    logic least_plus;
    logic least_next;

    assign equal_start = (i_tap_index[band] == i_cmd.start);
    assign equal_plus = (i_tap_index[band] == next_plus_r);
    assign equal_next = (i_tap_index[band] == next_index_r);
    assign least_start = (i_tap_index[band] >= i_cmd.start);
    assign least_plus = (i_tap_index[band] >= next_plus_r);
    assign least_next = (i_tap_index[band] >= next_index_r);
    assign at_next[band] = i_start ? equal_start : (advance ? equal_plus : equal_next);
    assign at_least[band] = i_start ? least_start : (advance ? least_plus : least_next);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r    <= 1'b0;
      tap_sample_r   <= '0;
      tap_flag_r     <= 1'b0;
      tap_index_r    <= '0;
      tap_at_next_r  <= 1'b1;
      tap_at_least_r <= 1'b1;
    end else begin
      tap_valid_r <= 1'b0;
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (tap_band == BAND_W'(band)) begin
          tap_valid_r    <= i_tap_valid[band];
          tap_sample_r   <= i_tap_sample[band];
          tap_flag_r     <= i_tap_flag[band];
          tap_index_r    <= i_tap_index[band];
          tap_at_next_r  <= at_next[band];
          tap_at_least_r <= at_least[band];
        end
      end
    end
  end

  // Sample taking
  take_e                          take_r;
  logic       [    CAP_LEN_W-1:0] taken_r;
  logic       [   AXI_DATA_W-1:0] beat_r;
  logic       [       FILL_W-1:0] fill_r;
  logic                           aborted_r;
  cap_cause_e                     cause_r;
  cap_state_e                     state_r;

  logic                           sample_in_range;
  logic                           sample_hit;
  logic                           sample_gap;
  logic                           sample_last;
  logic                           beat_done;
  logic       [   AXI_DATA_W-1:0] beat_nxt;
  logic                           buffer_push;
  logic                           buffer_ready;
  logic       [   AXI_DATA_W-1:0] buffer_in;
  logic                           taking;

  // Flag beats and the padding of the last group
  logic       [  GROUP_IDX_W-1:0] group_beat_r;
  logic       [GROUP_SAMPLES-1:0] group_flags_r;
  logic       [GROUP_SAMPLES-1:0] group_flags_nxt;
  logic       [GROUP_SAMPLES-1:0] flag_beat_r;
  logic                           flag_due_r;
  logic       [        PAD_W-1:0] pad_left_r;
  logic                           extra_due;
  logic                           extra_push;
  logic                           sample_push;
  logic                           group_done;

  // Events that abort
  logic                           full_event;
  logic                           gap_event;
  logic                           timebase_event;
  logic                           error_event;
  cap_cause_e                     abort_cause;
  logic                           abort_now;

  assign taking = (take_r == TAKE_WAIT) || (take_r == TAKE_RUN);
  assign sample_in_range = tap_valid_r && tap_at_least_r;
  assign sample_hit = taking && sample_in_range && tap_at_next_r;
  assign sample_gap = taking && sample_in_range && !tap_at_next_r ||
      (take_r == TAKE_RUN) && tap_valid_r && !tap_at_least_r;
  assign sample_last = (taken_r == len_r - 1'b1);
  assign beat_done = sample_hit && ((fill_r == '1) || sample_last);

  always_comb begin
    beat_nxt = beat_r;
    for (int slot = 0; slot < 8; slot++) begin
      if (fill_r == FILL_W'(slot)) begin
        beat_nxt[slot*SAMPLE_W+:SAMPLE_W] = tap_sample_r;
      end
    end
  end

  always_comb begin
    group_flags_nxt = group_flags_r;
    group_flags_nxt[{group_beat_r, fill_r}] = tap_flag_r;
  end

  assign group_done = beat_done && (group_beat_r == GROUP_IDX_W'(GROUP_BEATS - 1));

  // A flag or padding beat still waiting for room keeps the next sample beat
  // out, so the beats stay in order and that sample beat finds the buffer full
  assign extra_due = (pad_left_r != '0) || flag_due_r;
  assign full_event = beat_done && (!buffer_ready || extra_due);
  assign gap_event = sample_gap;
  assign timebase_event = taking && (live_gen != gen_r);
  assign error_event = i_b_valid && (i_b_resp != RESP_OKAY);

  always_comb begin
    abort_cause = CAUSE_NONE;
    if (!aborted_r && (state_r == CAP_RUNNING)) begin
      if (full_event) begin
        abort_cause = CAUSE_FULL;
      end else if (gap_event) begin
        abort_cause = CAUSE_DROPPED;
      end else if (timebase_event) begin
        abort_cause = CAUSE_TIMEBASE;
      end else if (error_event) begin
        abort_cause = CAUSE_WRITE_ERROR;
      end else if (i_abort) begin
        abort_cause = CAUSE_HOST;
      end
    end
  end

  assign abort_now   = (abort_cause != CAUSE_NONE);
  assign sample_push = beat_done && buffer_ready && !extra_due && !abort_now;
  assign extra_push  = extra_due && buffer_ready && (state_r == CAP_RUNNING) && !abort_now;
  assign buffer_push = sample_push || extra_push;
  assign buffer_in   = !extra_push ? beat_nxt : (pad_left_r != '0) ? '0 : AXI_DATA_W'(flag_beat_r);
  assign advance     = !i_start && !abort_now && sample_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= TAKE_IDLE;
      taken_r <= '0;
      beat_r <= '0;
      fill_r <= '0;
      band_r <= '0;
      len_r <= '0;
      next_index_r <= '0;
      next_plus_r <= '0;
      addr_r <= '0;
      gen_r <= '0;
      total_beats_r <= '0;
      group_beat_r <= '0;
      group_flags_r <= '0;
      flag_beat_r <= '0;
      flag_due_r <= 1'b0;
      pad_left_r <= '0;
    end else if (i_start) begin
      take_r <= TAKE_WAIT;
      taken_r <= '0;
      beat_r <= '0;
      fill_r <= '0;
      band_r <= i_cmd.band;
      len_r <= i_cmd.len;
      next_index_r <= i_cmd.start;
      next_plus_r <= i_cmd.start + 1'b1;
      addr_r <= i_cmd.addr;
      gen_r <= start_gen;
      total_beats_r <= snapshot_beats(i_cmd.len);
      group_beat_r <= '0;
      group_flags_r <= '0;
      flag_due_r <= 1'b0;
      pad_left_r <= '0;
    end else if (abort_now) begin
      take_r <= TAKE_IDLE;
      flag_due_r <= 1'b0;
      pad_left_r <= '0;
    end else begin
      if (sample_hit) begin
        take_r <= sample_last ? TAKE_DONE : TAKE_RUN;
        taken_r <= taken_r + 1'b1;
        next_index_r <= next_plus_r;
        next_plus_r <= next_plus_r + 1'b1;
        fill_r <= fill_r + 1'b1;
        beat_r <= beat_done ? '0 : beat_nxt;
        group_flags_r <= group_done ? '0 : group_flags_nxt;
      end

      // The flag beat follows the eighth sample beat, or the padding when the
      // snapshot ends inside a group
      if (sample_push) begin
        group_beat_r <= group_beat_r + 1'b1;
        if (group_done || sample_last) begin
          flag_beat_r <= group_flags_nxt;
          flag_due_r  <= 1'b1;
        end
        if (!group_done && sample_last) begin
          pad_left_r <= PAD_W'(GROUP_BEATS - 1) - PAD_W'(group_beat_r);
        end
      end

      if (extra_push) begin
        if (pad_left_r != '0) begin
          pad_left_r <= pad_left_r - 1'b1;
        end else begin
          flag_due_r <= 1'b0;
        end
      end
    end
  end

  // Capture buffer
  logic                  buffer_valid;
  logic [AXI_DATA_W-1:0] buffer_data;
  logic                  buffer_pop;
  logic [   COUNT_W-1:0] buffer_count;

  jsh_sync_fifo #(
      .DEPTH  (BUFFER_BEATS),
      .WIDTH  (AXI_DATA_W),
      .USE_RAM(1'b1)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(buffer_push),
      .i_data (buffer_in),
      .o_ready(buffer_ready),
      .o_valid(buffer_valid),
      .o_data (buffer_data),
      .i_ready(buffer_pop),
      .o_count(buffer_count)
  );

  // Burst addresses
  logic [BEAT_W-1:0] pushed_r;
  logic [BEAT_W-1:0] announced_r;
  logic [BEAT_W-1:0] sent_r;
  logic [BURST_W-1:0] outstanding_r;
  logic [BEAT_W-1:0] unannounced;
  logic all_in;
  logic aw_valid_r;
  axi_req_t aw_r;
  logic aw_fire;
  logic aw_want;
  logic [BEAT_W-1:0] burst_beats;

  assign unannounced = pushed_r - announced_r;
  assign all_in = (pushed_r == total_beats_r);
  assign aw_want = !aborted_r && (state_r == CAP_RUNNING) && !aw_valid_r &&
      ((unannounced >= BEAT_W'(BURST_BEATS)) || (all_in && (unannounced != '0)));
  assign burst_beats = (unannounced >= BEAT_W'(BURST_BEATS)) ? BEAT_W'(BURST_BEATS) : unannounced;
  assign aw_fire = aw_valid_r && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_r <= '0;
      pushed_r <= '0;
      announced_r <= '0;
    end else if (i_start) begin
      pushed_r <= '0;
      announced_r <= '0;
    end else begin
      if (buffer_push) begin
        pushed_r <= pushed_r + 1'b1;
      end
      if (aw_want) begin
        aw_valid_r <= 1'b1;
        aw_r <= '{
            addr: addr_r + AXI_ADDR_W'({announced_r, 3'b000}),
            len: AXI_LEN_W'(burst_beats - 1'b1)
        };
        announced_r <= announced_r + burst_beats;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  assign o_aw_valid = i_rst_n && aw_valid_r;
  assign o_aw = aw_r;

  // Beats follow their addresses. Beats that no address covers are dropped
  // after an abort, once the covered ones are out.
  logic [BEAT_W-1:0] accepted_r;
  logic w_fire;
  logic discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
    end else if (i_start) begin
      accepted_r <= '0;
    end else if (aw_fire) begin
      accepted_r <= announced_r;
    end
  end

  assign o_w_valid = buffer_valid && (sent_r != accepted_r);
  assign o_w_data = buffer_data;
  assign o_w_last = (sent_r[3:0] == 4'd15) || (sent_r + 1'b1 == accepted_r);
  assign w_fire = o_w_valid && i_w_ready;
  assign discard = aborted_r && buffer_valid && (sent_r == announced_r) && !aw_valid_r;
  assign buffer_pop = w_fire || discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
      outstanding_r <= '0;
    end else if (i_start) begin
      sent_r <= '0;
    end else begin
      if (w_fire) begin
        sent_r <= sent_r + 1'b1;
      end
      outstanding_r <= outstanding_r + BURST_W'(aw_fire) - BURST_W'(i_b_valid);
    end
  end

  // Status
  logic finished;
  logic irq_done_r;
  logic irq_error_r;

  assign finished = (take_r == TAKE_DONE) && all_in && (announced_r == pushed_r) && !aw_valid_r &&
      (sent_r == announced_r) && (outstanding_r == '0) && !i_b_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CAP_IDLE;
      cause_r <= CAUSE_NONE;
      aborted_r <= 1'b0;
      irq_done_r <= 1'b0;
      irq_error_r <= 1'b0;
    end else begin
      irq_done_r  <= 1'b0;
      irq_error_r <= 1'b0;
      if (i_start) begin
        state_r   <= CAP_RUNNING;
        cause_r   <= CAUSE_NONE;
        aborted_r <= 1'b0;
      end else if (abort_now) begin
        state_r <= CAP_ABORTED;
        cause_r <= abort_cause;
        aborted_r <= 1'b1;
        irq_error_r <= 1'b1;
      end else if ((state_r == CAP_RUNNING) && finished) begin
        state_r <= CAP_COMPLETE;
        irq_done_r <= 1'b1;
      end
      if (aborted_r && !o_draining) begin
        aborted_r <= 1'b0;
      end
    end
  end

  assign o_state = state_r;
  assign o_draining = aborted_r && (aw_valid_r || (sent_r != accepted_r) || buffer_valid ||
                                    (buffer_count != '0) || (outstanding_r != '0));
  assign o_waiting = (take_r == TAKE_WAIT);
  assign o_cause = cause_r;
  assign o_count = REG_DATA_W'(taken_r);
  assign o_irq_done = irq_done_r;
  assign o_irq_error = irq_error_r;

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

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ));

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    o_aw_valid |-> (int'(o_aw.addr[11:0]) + 8 * (int'(o_aw.len) + 1) <= 4096));

  a_beats_announced :
  assert property (@(posedge i_clk) disable iff (!reset_done) announced_r <= pushed_r);

  a_beats_sent :
  assert property (@(posedge i_clk) disable iff (!reset_done) sent_r <= accepted_r);

  a_no_response_without_burst :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_b_valid |-> (outstanding_r != '0));

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!reset_done) buffer_push |-> buffer_ready);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_start |-> (state_r != CAP_RUNNING) && !o_draining);

  a_quiet_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_aw_valid && !o_w_valid);

  a_push_alone :
  assert property (@(posedge i_clk) disable iff (!reset_done) !(sample_push && extra_push));

  a_whole_groups :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      i_start |=> int'(total_beats_r) % (GROUP_BEATS + 1) == 0);

  a_tap_compare :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      (tap_at_next_r == (tap_index_r == next_index_r)) &&
      (tap_at_least_r == (tap_index_r >= next_index_r)));
`endif

endmodule
