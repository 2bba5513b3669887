// Lane scheduler
//
// The channel control state lives in jsh_sched_chan and each channel's lane
// context in a 1R1W RAM. Each cycle a round-robin pick takes one eligible
// channel for a free lane, reads its context and applies a pending update that
// is due, and write-backs from the lanes move the channel to its next block.
// Stops are written as events when a channel reaches its stop block or at once
// for error stops, and a channel stays draining until its stop event has left
// the chain.
module jsh_lane_sched
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS,
    parameter int NUM_LN = NUM_LANES,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    input block_t i_writer_block[NUM_BD],
    input logic   i_input_lost  [NUM_BD],

    output logic      o_disp_valid[NUM_LN],
    output dispatch_t o_disp      [NUM_LN],
    input  logic      i_disp_ready[NUM_LN],

    input  logic       i_wb_valid[NUM_LN],
    input  writeback_t i_wb      [NUM_LN],
    output logic       o_wb_ready[NUM_LN],

    output logic   o_ev_valid,
    output event_t o_ev,
    input  logic   i_ev_ready,

    output logic      o_wreq_valid,
    output word_req_t o_wreq,
    input  logic      i_wreq_ready,

    input logic      i_wrsp_valid,
    input word_rsp_t i_wrsp,

    input logic i_released_valid,
    input ch_t  i_released_ch,

    // Calibration sequencer: commands, and the admission and idle query
    input  logic        i_cal_cmd_valid,
    input  cal_cmd_t    i_cal_cmd,
    output logic        o_cal_cmd_done,
    output cmd_result_e o_cal_cmd_result,
    input  logic        i_cal_query_valid,
    input  cal_query_t  i_cal_query,
    output logic        o_cal_query_done,
    output logic        o_cal_query_idle,
    output logic        o_cal_query_admit,

    output logic o_band_active[NUM_BD],
    output logic o_slot_in_use[NUM_BD][NUM_SLOTS],
    output logic o_profile_in_use[NUM_PROFILES],

    output logic [UPDATE_DELAY_W-1:0] o_update_delay,

    output logic o_irq_cmd_refused,
    output logic o_irq_error_stop
);

  localparam int CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int LN_IDX_W = (NUM_LN > 1) ? $clog2(NUM_LN) : 1;
  localparam block_t GUARD_BLOCKS = block_t'(unsigned'(LAG_GUARD_BLOCKS));

  // Channel state
  ch_state_e ch_state[NUM_CH];
  gen_t ch_gen[NUM_CH];
  ch_cfg_t ch_cfg[NUM_CH];
  block_t ch_next_block[NUM_CH];
  stop_reason_e ch_last_reason[NUM_CH];
  logic [NUM_CH-1:0] ch_on_lane;
  logic [NUM_CH-1:0] ch_pend_valid;
  logic [NUM_CH-1:0] ch_pend_due;
  block_t ch_pend_apply[NUM_CH];
  nco_words_t ch_pend_words[NUM_CH];
  stop_reason_e ch_stop_reason[NUM_CH];
  logic [NUM_CH-1:0] eligible;
  logic [NUM_CH-1:0] stop_due;
  logic [5:0] band_count[NUM_BD];
  logic any_admitted;

  block_t writer_r[NUM_BD];
  block_t guard_limit_r[NUM_BD];

  // Channel selection
  logic [NUM_CH-1:0] pick_mask_r;
  logic [NUM_CH-1:0] pick_above;
  logic [NUM_CH-1:0] pick_onehot;
  logic [NUM_CH-1:0] pick_select;
  logic [CH_IDX_W-1:0] pick_index;
  logic pick_found;
  logic pick_valid;
  block_t p_block;
  logic [BAND_W-1:0] p_band;
  logic p_apply;
  nco_words_t p_words;
  logic [NUM_CH-1:0] stop_onehot;

  // Lanes
  logic [NUM_LN-1:0] lane_free;
  logic [NUM_LN-1:0] lane_ready_free;
  logic [LN_IDX_W-1:0] pick_lane;
  logic lane_found;
  logic disp_valid_r[NUM_LN];
  dispatch_t disp_r[NUM_LN];

  // Dispatch pipeline: pick, RAM read, context out
  logic p_valid_r;
  ch_t p_ch;
  logic [LN_IDX_W-1:0] p_lane_r;
  logic [NUM_CH-1:0] p_onehot_r;
  logic r_valid_r;
  ch_t r_ch_r;
  logic [LN_IDX_W-1:0] r_lane_r;
  block_t r_block_r;
  logic r_apply_r;
  nco_words_t r_words_r;
  ch_ctx_t ram_rdata;

  // Write-back
  logic [LN_IDX_W-1:0] wb_pointer_r;
  logic [LN_IDX_W-1:0] wb_grant;
  logic wb_grant_valid;
  logic [NUM_LN-1:0] wb_take;
  writeback_t wb_selected;
  logic wb_valid_r;
  writeback_t wb_r;
  logic wb_current;
  logic ram_we;
  logic [CH_IDX_W-1:0] ram_waddr;
  ch_ctx_t ram_wdata;

  logic [NUM_CH-1:0] wrsp_hit_r;
  word_rsp_t wrsp_r;

  // Events
  logic start_ev_load;
  logic start_ev_done;
  stop_reason_e stop_reason;

  // Lag samples
  logic dispatch_lag_valid_r;
  block_t dispatch_lag_r;
  block_t r_writer_r;
  logic stop_lag_valid;
  block_t stop_lag;
  logic lag_valid;
  block_t lag_value;

  // Command unit
  logic cmd_accept_valid;
  ch_t cmd_accept_ch;
  ch_cfg_t cmd_accept_cfg;
  gen_t cmd_accept_gen;
  block_t cmd_accept_block;
  logic cmd_stop_valid;
  ch_t cmd_stop_ch;
  block_t cmd_stop_block;
  stop_reason_e cmd_stop_reason;
  logic cmd_pend_clear_valid;
  logic cmd_hold_valid;
  ch_t cmd_hold_ch;
  logic start_ctx_valid;
  // High channel bits are zero in a build with fewer channels
  /* verilator lint_off UNUSEDSIGNAL */
  ch_t start_ctx_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  ch_ctx_t start_ctx;
  logic start_ev_valid;
  event_t start_ev;

  function automatic logic [CH_IDX_W-1:0] onehot_index(input logic [NUM_CH-1:0] onehot);
    logic [CH_IDX_W-1:0] index;
    index = '0;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      if (onehot[channel]) index = index | CH_IDX_W'(unsigned'(channel));
    end
    return index;
  endfunction

  // Writer block and lag guard limit per band
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int band = 0; band < NUM_BD; band++) begin
        writer_r[band] <= '0;
        guard_limit_r[band] <= '0;
      end
    end else begin
      for (int band = 0; band < NUM_BD; band++) begin
        writer_r[band] <= i_writer_block[band];
        guard_limit_r[band] <= (writer_r[band] > GUARD_BLOCKS) ? writer_r[band] - GUARD_BLOCKS : '0;
      end
    end
  end

  // Channel state, eligibility and admission
  jsh_sched_chan #(
      .NUM_CH(NUM_CH),
      .NUM_BD(NUM_BD)
  ) u_chan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_writer_block    (writer_r),
      .i_guard_limit     (guard_limit_r),
      .i_input_lost      (i_input_lost),
      .i_pick            (pick_onehot),
      .i_wb_valid        (wb_valid_r),
      .i_wb              (wb_r),
      .o_wb_current      (wb_current),
      .i_wrsp_hit        (wrsp_hit_r),
      .i_wrsp            (wrsp_r),
      .i_stop            (stop_onehot),
      .i_stop_reason     (stop_reason),
      .i_start_ev_done   (start_ev_done),
      .i_start_ev_ch     (o_ev.ch),
      .i_released_valid  (i_released_valid),
      .i_released_ch     (i_released_ch),
      .i_accept_valid    (cmd_accept_valid),
      .i_accept_ch       (cmd_accept_ch),
      .i_accept_cfg      (cmd_accept_cfg),
      .i_accept_gen      (cmd_accept_gen),
      .i_accept_block    (cmd_accept_block),
      .i_stop_cmd_valid  (cmd_stop_valid),
      .i_stop_cmd_ch     (cmd_stop_ch),
      .i_stop_cmd_block  (cmd_stop_block),
      .i_stop_cmd_reason (cmd_stop_reason),
      .i_pend_clear_valid(cmd_pend_clear_valid),
      .i_hold_valid      (cmd_hold_valid),
      .i_hold_ch         (cmd_hold_ch),
      .o_state           (ch_state),
      .o_gen             (ch_gen),
      .o_cfg             (ch_cfg),
      .o_next_block      (ch_next_block),
      .o_last_reason     (ch_last_reason),
      .o_on_lane         (ch_on_lane),
      .o_pend_valid      (ch_pend_valid),
      .o_pend_due        (ch_pend_due),
      .o_pend_apply      (ch_pend_apply),
      .o_pend_words      (ch_pend_words),
      .o_eligible        (eligible),
      .o_stop_due        (stop_due),
      .o_stop_reason     (ch_stop_reason),
      .o_band_count      (band_count),
      .o_any_admitted    (any_admitted),
      .o_band_active     (o_band_active),
      .o_slot_in_use     (o_slot_in_use),
      .o_profile_in_use  (o_profile_in_use)
  );

  // Lane choice: a free output register, preferring a lane that is ready now
  always_comb begin
    for (int lane = 0; lane < NUM_LN; lane++) begin
      lane_free[lane] = !disp_valid_r[lane] && !(p_valid_r && int'(p_lane_r) == lane) &&
          !(r_valid_r && int'(r_lane_r) == lane);
      lane_ready_free[lane] = lane_free[lane] && i_disp_ready[lane];
    end
    pick_lane  = '0;
    lane_found = 1'b0;
    for (int lane = NUM_LN - 1; lane >= 0; lane--) begin
      if (lane_free[lane]) begin
        pick_lane  = LN_IDX_W'(unsigned'(lane));
        lane_found = 1'b1;
      end
    end
    for (int lane = NUM_LN - 1; lane >= 0; lane--) begin
      if (lane_ready_free[lane]) begin
        pick_lane = LN_IDX_W'(unsigned'(lane));
      end
    end
  end

  // Picks
  jsh_sched_rr #(
      .NUM_CH(NUM_CH)
  ) u_pick_rr (
      .i_request(eligible),
      .i_mask   (pick_mask_r),
      .o_select (pick_select),
      .o_above  (pick_above)
  );

  assign pick_found = |eligible;
  assign pick_index = onehot_index(pick_select);
  assign pick_valid = pick_found && lane_found;
  assign pick_onehot = pick_valid ? pick_select : '0;

  // The picked channel and its fields are taken in the cycle after the pick,
  // through its registered one-hot select, so that no read can pass the end
  // of the channel arrays. Pick and field select in one cycle missed the
  // clock. The fields cannot move in between: a channel is eligible only when
  // nothing changed it in the cycle before, and not while an NCO response for
  // it arrives.
  assign p_ch = ch_t'(onehot_index(p_onehot_r));

  typedef struct packed {
    block_t block;
    logic [BAND_W-1:0] band;
    logic apply;
    nco_words_t words;
  } fields_t;

  function automatic fields_t picked_fields(input logic [NUM_CH-1:0] onehot);
    fields_t fields;
    fields = '0;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      if (onehot[channel]) begin
        fields.block = ch_next_block[channel];
        fields.band  = ch_cfg[channel].band;
        fields.apply = ch_pend_due[channel];
        fields.words = ch_pend_words[channel];
      end
    end
    return fields;
  endfunction

  // always_comb, not assign, so that the reads inside the function count
  always_comb begin
    {p_block, p_band, p_apply, p_words} = picked_fields(p_onehot_r);
  end

  // Event slot and stops
  jsh_sched_events #(
      .NUM_CH(NUM_CH),
      .NUM_BD(NUM_BD)
  ) u_events (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_writer_block  (i_writer_block),
      .i_stop_due      (stop_due),
      .i_ch_stop_reason(ch_stop_reason),
      .i_ch_next_block (ch_next_block),
      .i_ch_gen        (ch_gen),
      .i_ch_cfg        (ch_cfg),
      .i_start_ev_valid(start_ev_valid),
      .i_start_ev      (start_ev),
      .o_start_ev_load (start_ev_load),
      .o_start_ev_done (start_ev_done),
      .o_stop          (stop_onehot),
      .o_stop_reason   (stop_reason),
      .o_ev_valid      (o_ev_valid),
      .o_ev            (o_ev),
      .i_ev_ready      (i_ev_ready),
      .o_stop_lag_valid(stop_lag_valid),
      .o_stop_lag      (stop_lag),
      .o_irq_error_stop(o_irq_error_stop)
  );

  // Write-back grant, one lane a cycle: the lowest offer at or above the
  // pointer, else the lowest
  always_comb begin
    wb_grant = '0;
    wb_grant_valid = 1'b0;
    for (int lane = NUM_LN - 1; lane >= 0; lane--) begin
      if (i_wb_valid[lane]) begin
        wb_grant = LN_IDX_W'(unsigned'(lane));
        wb_grant_valid = 1'b1;
      end
    end
    for (int lane = NUM_LN - 1; lane >= 0; lane--) begin
      if (i_wb_valid[lane] && lane >= int'(wb_pointer_r)) begin
        wb_grant = LN_IDX_W'(unsigned'(lane));
      end
    end

    wb_selected = '0;
    for (int lane = 0; lane < NUM_LN; lane++) begin
      wb_take[lane] = wb_grant_valid && int'(wb_grant) == lane;
      o_wb_ready[lane] = wb_take[lane];
      if (wb_take[lane]) begin
        wb_selected = i_wb[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pointer_r <= '0;
      wb_valid_r <= 1'b0;
      wb_r <= '0;
      wrsp_hit_r <= '0;
      wrsp_r <= '0;
      pick_mask_r <= '1;
    end else begin
      wb_valid_r <= wb_grant_valid;
      if (wb_grant_valid) begin
        wb_r <= wb_selected;
        wb_pointer_r <= (int'(wb_grant) == NUM_LN - 1) ? '0 : wb_grant + 1'b1;
      end
      // The channel is decoded here, since its compare reaches every channel
      for (int channel = 0; channel < NUM_CH; channel++) begin
        wrsp_hit_r[channel] <= i_wrsp_valid && i_wrsp.ch == ch_t'(channel);
      end
      if (i_wrsp_valid) begin
        wrsp_r <= i_wrsp;
      end
      if (pick_valid) begin
        pick_mask_r <= pick_above;
      end
    end
  end

  // Context RAM port arbitration: write-back first. Both enables are gated by
  // the reset so that the RAM sees known enables from the first edge on.
  always_comb begin
    ram_we = 1'b0;
    ram_waddr = CH_IDX_W'(wb_r.ch);
    ram_wdata = wb_r.ctx;
    if (wb_current && !wb_r.abandoned) begin
      ram_we = 1'b1;
    end else if (start_ctx_valid) begin
      ram_we = 1'b1;
      ram_waddr = CH_IDX_W'(start_ctx_ch);
      ram_wdata = start_ctx;
    end
  end

  jsh_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we && i_rst_n),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (p_valid_r && i_rst_n),
      .i_raddr(CH_IDX_W'(p_ch)),
      .o_rdata(ram_rdata)
  );

  // Dispatch pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      p_lane_r <= '0;
      p_onehot_r <= '0;
      r_valid_r <= 1'b0;
      r_ch_r <= '0;
      r_lane_r <= '0;
      r_block_r <= '0;
      r_apply_r <= 1'b0;
      r_words_r <= '0;
      r_writer_r <= '0;
      dispatch_lag_valid_r <= 1'b0;
      dispatch_lag_r <= '0;
      for (int lane = 0; lane < NUM_LN; lane++) begin
        disp_valid_r[lane] <= 1'b0;
        disp_r[lane] <= '0;
      end
    end else begin
      p_valid_r <= pick_valid;
      if (pick_valid) begin
        p_lane_r <= pick_lane;
      end
      p_onehot_r <= pick_onehot;

      // writer_r holds the writer block of the pick cycle here
      r_valid_r  <= p_valid_r;
      if (p_valid_r) begin
        r_ch_r <= p_ch;
        r_lane_r <= p_lane_r;
        r_block_r <= p_block;
        r_apply_r <= p_apply;
        r_words_r <= p_words;
        r_writer_r <= writer_r[(NUM_BD>1)?p_band : 1'b0];
      end

      dispatch_lag_valid_r <= r_valid_r;
      if (r_valid_r) begin
        dispatch_lag_r <= r_writer_r - r_block_r;
      end

      for (int lane = 0; lane < NUM_LN; lane++) begin
        if (disp_valid_r[lane] && i_disp_ready[lane]) begin
          disp_valid_r[lane] <= 1'b0;
        end
        if (r_valid_r && int'(r_lane_r) == lane) begin
          disp_valid_r[lane] <= 1'b1;
          disp_r[lane].ch <= r_ch_r;
          disp_r[lane].block <= r_block_r;
          disp_r[lane].ctx <= ram_rdata;
          if (r_apply_r) begin
            disp_r[lane].ctx.words <= r_words_r;
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LN; lane++) begin
      o_disp_valid[lane] = disp_valid_r[lane];
      o_disp[lane] = disp_r[lane];
    end
  end

  // Larger of the dispatch lag and the lag of an OVERRUN stop
  always_comb begin
    lag_valid = dispatch_lag_valid_r || stop_lag_valid;
    lag_value = dispatch_lag_r;
    if (stop_lag_valid && (!dispatch_lag_valid_r || stop_lag > dispatch_lag_r)) begin
      lag_value = stop_lag;
    end
  end

  // Registers and commands
  jsh_sched_cmd #(
      .NUM_CH(NUM_CH),
      .NUM_LN(NUM_LN),
      .NUM_BD(NUM_BD)
  ) u_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (i_reg_req),
      .o_reg_rsp         (o_reg_rsp),
      .i_ch_state        (ch_state),
      .i_ch_gen          (ch_gen),
      .i_ch_cfg          (ch_cfg),
      .i_ch_next_block   (ch_next_block),
      .i_ch_last_reason  (ch_last_reason),
      .i_ch_pend_valid   (ch_pend_valid),
      .i_ch_pend_apply   (ch_pend_apply),
      .i_writer_block    (writer_r),
      .i_band_count      (band_count),
      .i_any_admitted    (any_admitted),
      .i_lag_valid       (lag_valid),
      .i_lag             (lag_value),
      .o_accept_valid    (cmd_accept_valid),
      .o_accept_ch       (cmd_accept_ch),
      .o_accept_cfg      (cmd_accept_cfg),
      .o_accept_gen      (cmd_accept_gen),
      .o_accept_block    (cmd_accept_block),
      .o_stop_valid      (cmd_stop_valid),
      .o_stop_ch         (cmd_stop_ch),
      .o_stop_block      (cmd_stop_block),
      .o_stop_reason     (cmd_stop_reason),
      .o_pend_clear_valid(cmd_pend_clear_valid),
      .o_hold_valid      (cmd_hold_valid),
      .o_hold_ch         (cmd_hold_ch),
      .o_start_ctx_valid (start_ctx_valid),
      .o_start_ctx_ch    (start_ctx_ch),
      .o_start_ctx       (start_ctx),
      .i_start_ctx_ready (!(wb_current && !wb_r.abandoned)),
      .o_start_ev_valid  (start_ev_valid),
      .o_start_ev        (start_ev),
      .i_start_ev_taken  (start_ev_load),
      .i_start_ev_done   (start_ev_done),
      .o_wreq_valid      (o_wreq_valid),
      .o_wreq            (o_wreq),
      .i_wreq_ready      (i_wreq_ready),
      .i_wrsp_valid      (i_wrsp_valid),
      .i_wrsp            (i_wrsp),
      .i_cal_cmd_valid   (i_cal_cmd_valid),
      .i_cal_cmd         (i_cal_cmd),
      .o_cal_cmd_done    (o_cal_cmd_done),
      .o_cal_cmd_result  (o_cal_cmd_result),
      .i_query_valid     (i_cal_query_valid),
      .i_query_band      (i_cal_query.band),
      .i_query_count     (i_cal_query.count),
      .o_query_done      (o_cal_query_done),
      .o_query_admit     (o_cal_query_admit),
      .o_update_delay    (o_update_delay),
      .o_irq_cmd_refused (o_irq_cmd_refused)
  );

  // Every channel of the query idle; a channel past the build never is
  always_comb begin
    o_cal_query_idle = 1'b1;
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      if (i_cal_query.mask[channel]) begin
        if (channel >= NUM_CH) begin
          o_cal_query_idle = 1'b0;
        end else if (ch_state[channel] != CH_IDLE) begin
          o_cal_query_idle = 1'b0;
        end
      end
    end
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

  // The picked channel's fields do not move between the pick and their select
  fields_t chk_pick_fields;

  always_comb begin
    chk_pick_fields = picked_fields(pick_onehot);
  end

  a_pick_fields_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      p_valid_r |-> {p_block, p_band, p_apply, p_words} == $past(
      chk_pick_fields
  ));

  // Offers are held; the copies are kept by hand because $stable on a
  // generate-local net misbehaved in one of our simulators
  for (genvar lane = 0; lane < NUM_LN; lane++) begin : g_lane_checks
    dispatch_t lane_disp_last;
    logic      lane_waiting_last;
    always_ff @(posedge i_clk) begin
      lane_disp_last <= disp_r[lane];
      lane_waiting_last <= disp_valid_r[lane] && !i_disp_ready[lane];
    end

    property p_disp_held;
      @(posedge i_clk) disable iff (!past_valid)
        lane_waiting_last |-> disp_valid_r[lane] && disp_r[lane] == lane_disp_last;
    endproperty
    a_disp_held :
    assert property (p_disp_held);

    // An offer is the next block of an active channel marked on a lane
    property p_disp_next_block;
      @(posedge i_clk) disable iff (!reset_done)
        disp_valid_r[lane] |-> int'(disp_r[lane].ch) < NUM_CH &&
        ch_state[CH_IDX_W'(disp_r[lane].ch)] == CH_ACTIVE &&
        ch_on_lane[CH_IDX_W'(disp_r[lane].ch)] &&
        disp_r[lane].block == ch_next_block[CH_IDX_W'(disp_r[lane].ch)];
    endproperty
    a_disp_next_block :
    assert property (p_disp_next_block);

    // No channel is offered on two lanes
    for (genvar other = lane + 1; other < NUM_LN; other++) begin : g_pairs
      property p_one_offer;
        @(posedge i_clk) disable iff (!reset_done)
          !(disp_valid_r[lane] && disp_valid_r[other] && disp_r[lane].ch == disp_r[other].ch);
      endproperty
      a_one_offer :
      assert property (p_one_offer);
    end
  end

  // A stop event carries the first block not run of a draining channel
  property p_stop_event_block;
    @(posedge i_clk) disable iff (!reset_done)
      o_ev_valid && o_ev.kind == EV_STOP |->
      ch_state[CH_IDX_W'(o_ev.ch)] == CH_DRAINING && !ch_on_lane[CH_IDX_W'(o_ev.ch)] &&
      o_ev.sample == {ch_next_block[CH_IDX_W'(o_ev.ch)], BLOCK_SHIFT'(0)};
  endproperty
  a_stop_event_block :
  assert property (p_stop_event_block);

  // A picked channel is off the lanes, below the writer and inside the guard.
  // The guard is judged from copies of W up to three cycles old, so W may
  // have stepped one block past it when the pick is made.
  property p_pick_in_window;
    @(posedge i_clk) disable iff (!reset_done)
      pick_valid |-> !ch_on_lane[pick_index] &&
        ch_next_block[pick_index] < writer_r[(NUM_BD > 1) ? ch_cfg[pick_index].band : 1'b0] &&
        ch_next_block[pick_index] + GUARD_BLOCKS + 1 >=
        writer_r[(NUM_BD > 1) ? ch_cfg[pick_index].band : 1'b0];
  endproperty
  a_pick_in_window :
  assert property (p_pick_in_window);

  // A write-back belongs to the block on the lane
  property p_wb_matches;
    @(posedge i_clk) disable iff (!reset_done)
      wb_valid_r |-> wb_current && wb_r.block == ch_next_block[CH_IDX_W'(wb_r.ch)];
  endproperty
  a_wb_matches :
  assert property (p_wb_matches);

  // Gate arms come only for closed-loop channels
  property p_gate_closed_loop;
    @(posedge i_clk) disable iff (!reset_done)
      wb_valid_r && wb_r.gate_arm |-> ch_cfg[CH_IDX_W'(wb_r.ch)].mode == MODE_CLOSED;
  endproperty
  a_gate_closed_loop :
  assert property (p_gate_closed_loop);
`endif

endmodule
