// Scheduler channel state
//
// We hold the control state of every channel in flops and compare each
// channel's next block against its band's writer block, stop stamp, pending
// update and gate, one cycle behind the state. From those compares come the
// eligible and stop-due vectors for the picks in jsh_lane_sched. Every cause
// that changes a channel (picks, write-backs, word responses, commands, stops
// and releases) is applied here in one place, and the admission counts and
// the slot, band and profile locks follow the channel states.
module jsh_sched_chan
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registered writer block and lag guard limit per band
    input block_t i_writer_block[NUM_BD],
    input block_t i_guard_limit [NUM_BD],
    input logic   i_input_lost  [NUM_BD],

    // Dispatch and write-back
    input logic [NUM_CH-1:0] i_pick,
    input logic i_wb_valid,
    // Only the channel, block, generation and gate fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input writeback_t i_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_wb_current,

    // Registered word response, with its channel decoded and qualified by its
    // valid; the Doppler word is not needed here
    input logic [NUM_CH-1:0] i_wrsp_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    input word_rsp_t i_wrsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Events
    input logic         [NUM_CH-1:0] i_stop,
    input stop_reason_e              i_stop_reason,
    input logic                      i_start_ev_done,
    input ch_t                       i_start_ev_ch,
    input logic                      i_released_valid,
    input ch_t                       i_released_ch,

    // Command actions
    input logic    i_accept_valid,
    input ch_t     i_accept_ch,
    input ch_cfg_t i_accept_cfg,
    input gen_t    i_accept_gen,
    input block_t  i_accept_block,
    input logic    i_stop_cmd_valid,
    input ch_t     i_stop_cmd_ch,
    input block_t  i_stop_cmd_block,
    input logic    i_pend_clear_valid,
    input logic    i_hold_valid,
    input ch_t     i_hold_ch,

    // Reason of a stop command
    input stop_reason_e i_stop_cmd_reason,

    // Channel state
    output ch_state_e                 o_state      [NUM_CH],
    output gen_t                      o_gen        [NUM_CH],
    output ch_cfg_t                   o_cfg        [NUM_CH],
    output block_t                    o_next_block [NUM_CH],
    output stop_reason_e              o_last_reason[NUM_CH],
    output logic         [NUM_CH-1:0] o_on_lane,
    output logic         [NUM_CH-1:0] o_pend_valid,
    output logic         [NUM_CH-1:0] o_pend_due,
    output block_t                    o_pend_apply [NUM_CH],
    output nco_words_t                o_pend_words [NUM_CH],
    output logic         [NUM_CH-1:0] o_eligible,
    output logic         [NUM_CH-1:0] o_stop_due,
    output stop_reason_e              o_stop_reason[NUM_CH],

    // Admission counts and locks
    output logic [5:0] o_band_count    [      NUM_BD],
    output logic       o_any_admitted,
    output logic       o_band_active   [      NUM_BD],
    output logic       o_slot_in_use   [      NUM_BD][NUM_SLOTS],
    output logic       o_profile_in_use[NUM_PROFILES]
);

  // Per-channel control state
  ch_state_e state_r[NUM_CH];
  ch_state_e state_nxt[NUM_CH];
  gen_t gen_r[NUM_CH];
  gen_t gen_nxt[NUM_CH];
  ch_cfg_t cfg_r[NUM_CH];
  ch_cfg_t cfg_nxt[NUM_CH];
  block_t next_block_r[NUM_CH];
  block_t next_block_nxt[NUM_CH];
  stop_reason_e last_reason_r[NUM_CH];
  stop_reason_e last_reason_nxt[NUM_CH];
  logic [NUM_CH-1:0] init_r;
  logic [NUM_CH-1:0] init_nxt;
  logic [NUM_CH-1:0] on_lane_r;
  logic [NUM_CH-1:0] on_lane_nxt;
  logic [NUM_CH-1:0] stale_r;
  logic [NUM_CH-1:0] stale_nxt;
  logic [NUM_CH-1:0] err_r;
  logic [NUM_CH-1:0] err_nxt;
  stop_reason_e err_reason_r[NUM_CH];
  stop_reason_e err_reason_nxt[NUM_CH];
  logic [NUM_CH-1:0] stop_valid_r;
  logic [NUM_CH-1:0] stop_valid_nxt;
  block_t stop_block_r[NUM_CH];
  block_t stop_block_nxt[NUM_CH];
  stop_reason_e stop_cmd_reason_r[NUM_CH];
  stop_reason_e stop_cmd_reason_nxt[NUM_CH];
  logic [NUM_CH-1:0] pend_valid_r;
  logic [NUM_CH-1:0] pend_valid_nxt;
  logic [NUM_CH-1:0] pend_stop_r;
  logic [NUM_CH-1:0] pend_stop_nxt;
  block_t pend_apply_r[NUM_CH];
  block_t pend_apply_nxt[NUM_CH];
  nco_words_t pend_words_r[NUM_CH];
  nco_words_t pend_words_nxt[NUM_CH];
  logic [NUM_CH-1:0] gate_armed_r;
  logic [NUM_CH-1:0] gate_armed_nxt;
  block_t gate_block_r[NUM_CH];
  block_t gate_block_nxt[NUM_CH];

  // Registered compares, one cycle behind the state
  logic [NUM_CH-1:0] below_writer_r;
  logic [NUM_CH-1:0] lagging_r;
  logic [NUM_CH-1:0] host_stop_r;
  logic [NUM_CH-1:0] lost_stop_r;
  logic [NUM_CH-1:0] gate_closed_r;
  logic [NUM_CH-1:0] pend_due_r;

  // Decoded causes
  logic [NUM_CH-1:0] ready_base;
  logic [NUM_CH-1:0] hold_mask;
  logic [NUM_CH-1:0] wrsp_now;
  logic [NUM_CH-1:0] band_lost;
  logic [NUM_CH-1:0] lag_trip;
  logic [NUM_CH-1:0] wb_hit;
  logic [NUM_CH-1:0] release_hit;

  logic [5:0] band_count_r[NUM_BD];
  logic [NUM_BD-1:0] band_add;
  logic [NUM_BD-1:0] band_remove;
  logic any_admitted_r;


  // Per-channel compares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_writer_r <= '0;
      lagging_r <= '0;
      host_stop_r <= '0;
      lost_stop_r <= '0;
      gate_closed_r <= '0;
      pend_due_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CH; channel++) begin
        block_t next_block;
        block_t writer;
        block_t guard_limit;
        next_block = next_block_r[channel];
        writer = i_writer_block[(NUM_BD>1)?cfg_r[channel].band : 1'b0];
        guard_limit = i_guard_limit[(NUM_BD>1)?cfg_r[channel].band : 1'b0];
        below_writer_r[channel] <= next_block < writer;
        lagging_r[channel] <= next_block < guard_limit;
        host_stop_r[channel] <= stop_valid_r[channel] && next_block >= stop_block_r[channel];
        lost_stop_r[channel] <= pend_valid_r[channel] && pend_stop_r[channel] &&
            next_block >= pend_apply_r[channel];
        gate_closed_r[channel] <= gate_armed_r[channel] && next_block >= gate_block_r[channel];
        pend_due_r[channel] <= pend_valid_r[channel] && !pend_stop_r[channel] &&
            next_block >= pend_apply_r[channel];
      end
    end
  end

  // Eligibility
  always_comb begin
    for (int channel = 0; channel < NUM_CH; channel++) begin
      hold_mask[channel] = i_hold_valid && i_hold_ch == ch_t'(channel);
      wrsp_now[channel] = i_wrsp_hit[channel];
      band_lost[channel] = i_input_lost[(NUM_BD>1)?cfg_r[channel].band : 1'b0];
      ready_base[channel] = state_r[channel] == CH_ACTIVE && !init_r[channel] &&
          !on_lane_r[channel] && !stale_r[channel];
      // A pick is dispatched with the fields of the next cycle, which an NCO
      // response for the channel arriving now would change
      o_eligible[channel] = ready_base[channel] && !hold_mask[channel] && !wrsp_now[channel] &&
          !err_r[channel] &&
          below_writer_r[channel] && !lagging_r[channel] && !gate_closed_r[channel] &&
          !host_stop_r[channel] && !lost_stop_r[channel];
      // A host stop waits while the gate is closed, because the loop update
      // for that block can still carry LOST, which wins the tie
      o_stop_due[channel] = ready_base[channel] && (err_r[channel] || lost_stop_r[channel] ||
          (host_stop_r[channel] && !gate_closed_r[channel]));
      lag_trip[channel] = ready_base[channel] && lagging_r[channel] && !err_r[channel];

      if (err_r[channel]) begin
        o_stop_reason[channel] = err_reason_r[channel];
      end else if (lost_stop_r[channel]) begin
        o_stop_reason[channel] = STOP_LOST;
      end else begin
        o_stop_reason[channel] = stop_cmd_reason_r[channel];
      end
    end
  end

  // Write-back and release by channel. A channel number past the build
  // matches no channel, so such a write-back is dropped and such a release
  // is ignored.
  always_comb begin
    for (int channel = 0; channel < NUM_CH; channel++) begin
      wb_hit[channel] = i_wb_valid && i_wb.ch == ch_t'(channel) &&
          state_r[channel] == CH_ACTIVE && on_lane_r[channel] &&
          i_wb.ctx.gen == gen_r[channel];
      release_hit[channel] = i_released_valid && i_released_ch == ch_t'(channel) &&
          state_r[channel] == CH_DRAINING;
    end
  end

  // A write-back of an older run cannot happen while stops wait for the lane,
  // but it is dropped rather than trusted.
  assign o_wb_current = |wb_hit;

  // Channel next state. Every cause that can meet on one channel is resolved
  // here, in the order of the statements below.
  always_comb begin
    for (int channel = 0; channel < NUM_CH; channel++) begin
      logic wrsp_hit;
      logic wrsp_take;
      logic wrsp_loop;
      logic wb_pend_match;

      state_nxt[channel] = state_r[channel];
      gen_nxt[channel] = gen_r[channel];
      cfg_nxt[channel] = cfg_r[channel];
      next_block_nxt[channel] = next_block_r[channel];
      last_reason_nxt[channel] = last_reason_r[channel];
      init_nxt[channel] = init_r[channel];
      on_lane_nxt[channel] = on_lane_r[channel];
      stale_nxt[channel] = 1'b0;
      err_nxt[channel] = err_r[channel];
      err_reason_nxt[channel] = err_reason_r[channel];
      stop_valid_nxt[channel] = stop_valid_r[channel];
      stop_block_nxt[channel] = stop_block_r[channel];
      stop_cmd_reason_nxt[channel] = stop_cmd_reason_r[channel];
      pend_valid_nxt[channel] = pend_valid_r[channel];
      pend_stop_nxt[channel] = pend_stop_r[channel];
      pend_apply_nxt[channel] = pend_apply_r[channel];
      pend_words_nxt[channel] = pend_words_r[channel];
      gate_armed_nxt[channel] = gate_armed_r[channel];
      gate_block_nxt[channel] = gate_block_r[channel];

      wrsp_hit = i_wrsp_hit[channel] && state_r[channel] == CH_ACTIVE && i_wrsp.gen == gen_r[channel];
      wrsp_loop = i_wrsp.src == WSRC_LOOP;
      wrsp_take = wrsp_hit && (wrsp_loop ? cfg_r[channel].mode == MODE_CLOSED :
          (i_wrsp.src == WSRC_HOST && cfg_r[channel].mode != MODE_CLOSED));

      wb_pend_match = pend_valid_r[channel] && pend_apply_r[channel] == i_wb.gate_block;

      // Error stops
      if (state_r[channel] == CH_ACTIVE && band_lost[channel] && !err_r[channel]) begin
        err_nxt[channel] = 1'b1;
        err_reason_nxt[channel] = STOP_INPUT_LOST;
      end else if (lag_trip[channel]) begin
        err_nxt[channel] = 1'b1;
        err_reason_nxt[channel] = STOP_OVERRUN;
      end

      // Lane write-back
      if (wb_hit[channel]) begin
        on_lane_nxt[channel] = 1'b0;
        stale_nxt[channel]   = 1'b1;
        if (i_wb.abandoned) begin
          if (!err_nxt[channel]) begin
            err_nxt[channel] = 1'b1;
            err_reason_nxt[channel] = STOP_OVERRUN;
          end
        end else begin
          next_block_nxt[channel] = i_wb.block + 1'b1;
          if (i_wb.gate_arm && cfg_r[channel].mode == MODE_CLOSED && !wb_pend_match) begin
            gate_armed_nxt[channel] = 1'b1;
            gate_block_nxt[channel] = i_wb.gate_block;
          end
        end
      end

      // Dispatch takes a due update with it
      if (i_pick[channel]) begin
        on_lane_nxt[channel] = 1'b1;
        if (pend_due_r[channel]) begin
          pend_valid_nxt[channel] = 1'b0;
        end
      end

      // Pending update from the NCO bank; a newer one replaces the old
      if (wrsp_take) begin
        stale_nxt[channel] = 1'b1;
        pend_valid_nxt[channel] = 1'b1;
        pend_stop_nxt[channel] = i_wrsp.stop;
        pend_apply_nxt[channel] = i_wrsp.apply_block;
        pend_words_nxt[channel] = i_wrsp.words;
        if (wrsp_loop) begin
          gate_armed_nxt[channel] = 1'b0;
        end
      end

      // Host commands
      if (i_stop_cmd_valid && i_stop_cmd_ch == ch_t'(channel)) begin
        stale_nxt[channel] = 1'b1;
        stop_valid_nxt[channel] = 1'b1;
        stop_block_nxt[channel] = i_stop_cmd_block;
        stop_cmd_reason_nxt[channel] = i_stop_cmd_reason;
      end
      if (i_pend_clear_valid && i_hold_ch == ch_t'(channel)) begin
        stale_nxt[channel] = 1'b1;
        pend_valid_nxt[channel] = 1'b0;
      end

      // Stop event written
      if (i_stop[channel]) begin
        state_nxt[channel] = CH_DRAINING;
        last_reason_nxt[channel] = i_stop_reason;
        err_nxt[channel] = 1'b0;
        stop_valid_nxt[channel] = 1'b0;
        pend_valid_nxt[channel] = 1'b0;
        gate_armed_nxt[channel] = 1'b0;
      end

      // Stop event has left the chain
      if (release_hit[channel]) begin
        state_nxt[channel] = CH_IDLE;
      end

      // Start accepted; the context and start event follow
      if (i_accept_valid && i_accept_ch == ch_t'(channel)) begin
        state_nxt[channel] = CH_ACTIVE;
        gen_nxt[channel] = i_accept_gen;
        cfg_nxt[channel] = i_accept_cfg;
        next_block_nxt[channel] = i_accept_block;
        init_nxt[channel] = 1'b1;
        on_lane_nxt[channel] = 1'b0;
        stale_nxt[channel] = 1'b1;
        err_nxt[channel] = 1'b0;
        stop_valid_nxt[channel] = 1'b0;
        pend_valid_nxt[channel] = 1'b0;
        gate_armed_nxt[channel] = 1'b0;
      end
      if (i_start_ev_done && i_start_ev_ch == ch_t'(channel)) begin
        init_nxt[channel] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CH; channel++) begin
        state_r[channel] <= CH_IDLE;
        gen_r[channel] <= '0;
        cfg_r[channel] <= '0;
        next_block_r[channel] <= '0;
        last_reason_r[channel] <= STOP_NONE;
        err_reason_r[channel] <= STOP_NONE;
        stop_block_r[channel] <= '0;
        stop_cmd_reason_r[channel] <= STOP_HOST;
        pend_apply_r[channel] <= '0;
        pend_words_r[channel] <= '0;
        gate_block_r[channel] <= '0;
      end
      init_r <= '0;
      on_lane_r <= '0;
      stale_r <= '0;
      err_r <= '0;
      stop_valid_r <= '0;
      pend_valid_r <= '0;
      pend_stop_r <= '0;
      gate_armed_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CH; channel++) begin
        state_r[channel] <= state_nxt[channel];
        gen_r[channel] <= gen_nxt[channel];
        cfg_r[channel] <= cfg_nxt[channel];
        next_block_r[channel] <= next_block_nxt[channel];
        last_reason_r[channel] <= last_reason_nxt[channel];
        err_reason_r[channel] <= err_reason_nxt[channel];
        stop_block_r[channel] <= stop_block_nxt[channel];
        stop_cmd_reason_r[channel] <= stop_cmd_reason_nxt[channel];
        pend_apply_r[channel] <= pend_apply_nxt[channel];
        pend_words_r[channel] <= pend_words_nxt[channel];
        gate_block_r[channel] <= gate_block_nxt[channel];
      end
      init_r <= init_nxt;
      on_lane_r <= on_lane_nxt;
      stale_r <= stale_nxt;
      err_r <= err_nxt;
      stop_valid_r <= stop_valid_nxt;
      pend_valid_r <= pend_valid_nxt;
      pend_stop_r <= pend_stop_nxt;
      gate_armed_r <= gate_armed_nxt;
    end
  end

  // A band loses at most one channel a cycle, because releases arrive one at a
  // time on a single port and release_hit decodes its channel number.
  always_comb begin
    for (int band = 0; band < NUM_BD; band++) begin
      band_add[band] = i_accept_valid && int'(i_accept_cfg.band) == band;
      band_remove[band] = 1'b0;
      for (int channel = 0; channel < NUM_CH; channel++) begin
        if (release_hit[channel] && int'(cfg_r[channel].band) == band) begin
          band_remove[band] = 1'b1;
        end
      end
    end
  end

  // Admission counts and locks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int band = 0; band < NUM_BD; band++) begin
        band_count_r[band]  <= '0;
        o_band_active[band] <= 1'b0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          o_slot_in_use[band][slot] <= 1'b0;
        end
      end
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        o_profile_in_use[profile] <= 1'b0;
      end
      any_admitted_r <= 1'b0;
    end else begin
      logic any_admitted;
      for (int band = 0; band < NUM_BD; band++) begin
        if (band_add[band] && !band_remove[band]) begin
          band_count_r[band] <= band_count_r[band] + 1'b1;
        end else if (band_remove[band] && !band_add[band]) begin
          band_count_r[band] <= band_count_r[band] - 1'b1;
        end
      end

      any_admitted = 1'b0;
      for (int band = 0; band < NUM_BD; band++) begin
        logic band_active;
        band_active = 1'b0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          logic in_use;
          in_use = 1'b0;
          for (int channel = 0; channel < NUM_CH; channel++) begin
            if (state_r[channel] != CH_IDLE && int'(cfg_r[channel].band) == band &&
                int'(cfg_r[channel].slot) == slot) begin
              in_use = 1'b1;
            end
          end
          o_slot_in_use[band][slot] <= in_use;
        end
        for (int channel = 0; channel < NUM_CH; channel++) begin
          if (state_r[channel] != CH_IDLE && int'(cfg_r[channel].band) == band) begin
            band_active = 1'b1;
          end
        end
        o_band_active[band] <= band_active;
        any_admitted = any_admitted || band_active;
      end
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        logic in_use;
        in_use = 1'b0;
        for (int channel = 0; channel < NUM_CH; channel++) begin
          if (state_r[channel] != CH_IDLE && int'(cfg_r[channel].profile) == profile) begin
            in_use = 1'b1;
          end
        end
        o_profile_in_use[profile] <= in_use;
      end
      any_admitted_r <= any_admitted;
    end
  end

  // Outputs
  always_comb begin
    for (int channel = 0; channel < NUM_CH; channel++) begin
      o_state[channel] = state_r[channel];
      o_gen[channel] = gen_r[channel];
      o_cfg[channel] = cfg_r[channel];
      o_next_block[channel] = next_block_r[channel];
      o_last_reason[channel] = last_reason_r[channel];
      o_pend_apply[channel] = pend_apply_r[channel];
      o_pend_words[channel] = pend_words_r[channel];
    end
    for (int band = 0; band < NUM_BD; band++) begin
      o_band_count[band] = band_count_r[band];
    end
  end

  assign o_on_lane = on_lane_r;
  assign o_pend_valid = pend_valid_r;
  assign o_pend_due = pend_due_r;
  assign o_any_admitted = any_admitted_r;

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

  for (genvar channel = 0; channel < NUM_CH; channel++) begin : g_channel_checks
    block_t channel_block;
    logic   channel_accept;
    assign channel_block  = next_block_r[channel];
    assign channel_accept = i_accept_valid && i_accept_ch == ch_t'(channel);

    // The block counter moves only by one at a write-back or to the start block
    // (registered copies instead of $past)
    block_t channel_block_last;
    logic   channel_accept_last;
    always_ff @(posedge i_clk) begin
      channel_block_last  <= channel_block;
      channel_accept_last <= channel_accept;
    end

    property p_block_steps;
      @(posedge i_clk) disable iff (!past_valid)
        channel_block != channel_block_last |->
        channel_accept_last || channel_block == channel_block_last + 1'b1;
    endproperty
    a_block_steps :
    assert property (p_block_steps);

    // Never picked twice
    property p_single_lane;
      @(posedge i_clk) disable iff (!reset_done) i_pick[channel] |-> !on_lane_r[channel];
    endproperty
    a_single_lane :
    assert property (p_single_lane);

    // Stops wait for the lane
    property p_stop_off_lane;
      @(posedge i_clk) disable iff (!reset_done) i_stop[channel] |-> !on_lane_r[channel];
    endproperty
    a_stop_off_lane :
    assert property (p_stop_off_lane);

    // A start finds the channel idle
    property p_start_idle;
      @(posedge i_clk) disable iff (!reset_done) channel_accept |-> state_r[channel] == CH_IDLE;
    endproperty
    a_start_idle :
    assert property (p_start_idle);

    // Released only while draining
    property p_release_draining;
      @(posedge i_clk) disable iff (!reset_done)
        i_released_valid && i_released_ch == ch_t'(channel) |-> state_r[channel] == CH_DRAINING;
    endproperty
    a_release_draining :
    assert property (p_release_draining);

    // Host stops and update clears act on active channels only
    property p_stop_cmd_active;
      @(posedge i_clk) disable iff (!reset_done)
        i_stop_cmd_valid && i_stop_cmd_ch == ch_t'(channel) |-> state_r[channel] == CH_ACTIVE;
    endproperty
    a_stop_cmd_active :
    assert property (p_stop_cmd_active);

    property p_pend_clear_active;
      @(posedge i_clk) disable iff (!reset_done)
        i_pend_clear_valid && i_hold_ch == ch_t'(channel) |-> state_r[channel] == CH_ACTIVE;
    endproperty
    a_pend_clear_active :
    assert property (p_pend_clear_active);
  end

  property p_one_release;
    @(posedge i_clk) disable iff (!reset_done) $onehot0(
        release_hit
    );
  endproperty
  a_one_release :
  assert property (p_one_release);

  // Counts stay within the channels of the build
  for (genvar band = 0; band < NUM_BD; band++) begin : g_band_checks
    property p_count_floor;
      @(posedge i_clk) disable iff (!reset_done)
        band_remove[band] && !band_add[band] |-> band_count_r[band] != '0;
    endproperty
    a_count_floor :
    assert property (p_count_floor);

    property p_count_ceiling;
      @(posedge i_clk) disable iff (!reset_done) int'(band_count_r[band]) <= NUM_CH;
    endproperty
    a_count_ceiling :
    assert property (p_count_ceiling);
  end

  property p_pick_and_stop_apart;
    @(posedge i_clk) disable iff (!reset_done) (i_pick & i_stop) == '0;
  endproperty
  a_pick_and_stop_apart :
  assert property (p_pick_and_stop_apart);
`endif

endmodule
