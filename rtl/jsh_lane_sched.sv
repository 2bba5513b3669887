// Lane scheduler
//
// We keep every channel's control state in flops (block counters, stop stamps,
// pending update, update gate) and its lane context in a 1R1W RAM. Each cycle a
// round-robin pick takes one eligible channel for a free lane, reads its context
// and applies a pending update that is due, and write-backs from the lanes move
// the channel to its next block. Stops are written as events when a channel
// reaches its stop block or at once for error stops, and a channel stays
// draining until its stop event has left the chain.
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

  block_t writer_r[NUM_BD];
  block_t guard_limit_r[NUM_BD];

  // Channel selection
  logic [NUM_CH-1:0] ready_base;
  logic [NUM_CH-1:0] hold_mask;
  logic [NUM_CH-1:0] eligible;
  logic [NUM_CH-1:0] stop_due;
  logic [NUM_CH-1:0] lag_trip;
  logic [NUM_CH-1:0] band_lost;
  logic [CH_IDX_W-1:0] pick_pointer_r;
  logic [CH_IDX_W-1:0] stop_pointer_r;
  logic [NUM_CH-1:0] pick_onehot;
  logic [CH_IDX_W-1:0] pick_index;
  logic pick_found;
  logic pick_valid;
  logic [NUM_CH-1:0] stop_onehot;
  logic [CH_IDX_W-1:0] stop_index;
  logic stop_found;
  logic stop_fire;

  // Lanes
  logic [NUM_LN-1:0] lane_free;
  logic [NUM_LN-1:0] lane_ready_free;
  logic [LN_IDX_W-1:0] pick_lane;
  logic lane_found;
  logic disp_valid_r[NUM_LN];
  dispatch_t disp_r[NUM_LN];

  // Dispatch pipeline: pick, RAM read, context out
  logic p_valid_r;
  ch_t p_ch_r;
  logic [LN_IDX_W-1:0] p_lane_r;
  block_t p_block_r;
  logic [BAND_W-1:0] p_band_r;
  logic p_apply_r;
  nco_words_t p_words_r;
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
  logic wb_valid_r;
  writeback_t wb_r;
  logic wb_current;
  logic wb_pend_match;
  logic ram_we;
  logic [CH_IDX_W-1:0] ram_waddr;
  ch_ctx_t ram_wdata;

  // Word responses; the Doppler word is not needed here
  logic wrsp_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  word_rsp_t wrsp_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Events
  logic ev_valid_r;
  event_t ev_r;
  logic ev_free;
  logic start_ev_load;
  logic start_ev_done;
  event_t stop_event;
  stop_reason_e stop_reason;
  logic irq_error_stop_r;

  // Lag samples
  logic dispatch_lag_valid_r;
  block_t dispatch_lag_r;
  logic stop_lag_pending_r;
  block_t stop_lag_block_r;
  logic [BAND_W-1:0] stop_lag_band_r;
  logic stop_lag_valid_r;
  block_t stop_lag_r;
  logic lag_valid;
  block_t lag_value;

  // Admission counts
  logic [5:0] band_count_r[NUM_BD];
  logic any_admitted_r;

  // Command unit
  logic cmd_accept_valid;
  ch_t cmd_accept_ch;
  ch_cfg_t cmd_accept_cfg;
  gen_t cmd_accept_gen;
  block_t cmd_accept_block;
  logic cmd_stop_valid;
  ch_t cmd_stop_ch;
  block_t cmd_stop_block;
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

  function automatic logic [CH_IDX_W-1:0] lowest_index(input logic [NUM_CH-1:0] vector);
    logic [CH_IDX_W-1:0] index;
    index = '0;
    for (int channel = NUM_CH - 1; channel >= 0; channel--) begin
      if (vector[channel]) index = CH_IDX_W'(unsigned'(channel));
    end
    return index;
  endfunction

  // Round-robin: the lowest request at or above the pointer, else the lowest
  function automatic logic [CH_IDX_W-1:0] round_robin(input logic [NUM_CH-1:0] request,
                                                      input logic [CH_IDX_W-1:0] pointer);
    logic [NUM_CH-1:0] upper;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      upper[channel] = request[channel] && channel >= int'(pointer);
    end
    return (|upper) ? lowest_index(upper) : lowest_index(request);
  endfunction

  function automatic logic [CH_IDX_W-1:0] next_pointer(input logic [CH_IDX_W-1:0] index);
    return (int'(index) == NUM_CH - 1) ? '0 : index + 1'b1;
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
        logic [BAND_W-1:0] band;
        next_block = next_block_r[channel];
        band = (NUM_BD > 1) ? cfg_r[channel].band : '0;
        below_writer_r[channel] <= next_block < writer_r[band];
        lagging_r[channel] <= next_block < guard_limit_r[band];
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
      hold_mask[channel] = cmd_hold_valid && cmd_hold_ch == ch_t'(channel);
      band_lost[channel] = i_input_lost[(NUM_BD>1)?cfg_r[channel].band : 1'b0];
      ready_base[channel] = state_r[channel] == CH_ACTIVE && !init_r[channel] &&
          !on_lane_r[channel] && !stale_r[channel];
      eligible[channel] = ready_base[channel] && !hold_mask[channel] && !err_r[channel] &&
          below_writer_r[channel] && !lagging_r[channel] && !gate_closed_r[channel] &&
          !host_stop_r[channel] && !lost_stop_r[channel];
      stop_due[channel] = ready_base[channel] &&
          (err_r[channel] || host_stop_r[channel] || lost_stop_r[channel]);
      lag_trip[channel] = ready_base[channel] && lagging_r[channel] && !err_r[channel];
    end
  end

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
  always_comb begin
    pick_found  = |eligible;
    pick_index  = round_robin(eligible, pick_pointer_r);
    pick_valid  = pick_found && lane_found;
    pick_onehot = '0;
    if (pick_valid) begin
      pick_onehot[pick_index] = 1'b1;
    end

    stop_found  = |stop_due;
    stop_index  = round_robin(stop_due, stop_pointer_r);
    stop_onehot = '0;
    if (stop_fire) begin
      stop_onehot[stop_index] = 1'b1;
    end
  end

  // Event slot: start events first, then stops
  assign ev_free = !ev_valid_r || i_ev_ready;
  assign start_ev_load = start_ev_valid && ev_free;
  assign stop_fire = stop_found && ev_free && !start_ev_valid;
  assign start_ev_done = ev_valid_r && i_ev_ready && ev_r.kind == EV_START;

  always_comb begin
    if (err_r[stop_index]) begin
      stop_reason = err_reason_r[stop_index];
    end else if (lost_stop_r[stop_index]) begin
      stop_reason = STOP_LOST;
    end else begin
      stop_reason = STOP_HOST;
    end
    stop_event = '0;
    stop_event.kind = EV_STOP;
    stop_event.ch = ch_t'(stop_index);
    stop_event.gen = gen_r[stop_index];
    stop_event.band = cfg_r[stop_index].band;
    stop_event.slot = cfg_r[stop_index].slot;
    stop_event.mode = cfg_r[stop_index].mode;
    stop_event.profile = cfg_r[stop_index].profile;
    stop_event.reason = stop_reason;
    stop_event.sample = {next_block_r[stop_index], BLOCK_SHIFT'(0)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
      ev_r <= '0;
      irq_error_stop_r <= 1'b0;
      stop_lag_pending_r <= 1'b0;
      stop_lag_block_r <= '0;
      stop_lag_band_r <= '0;
    end else begin
      irq_error_stop_r   <= 1'b0;
      stop_lag_pending_r <= 1'b0;
      if (ev_valid_r && i_ev_ready) begin
        ev_valid_r <= 1'b0;
      end
      if (start_ev_load) begin
        ev_valid_r <= 1'b1;
        ev_r <= start_ev;
      end else if (stop_fire) begin
        ev_valid_r <= 1'b1;
        ev_r <= stop_event;
        irq_error_stop_r <= stop_reason == STOP_LOST || stop_reason == STOP_OVERRUN ||
            stop_reason == STOP_INPUT_LOST;
        stop_lag_pending_r <= stop_reason == STOP_OVERRUN;
        stop_lag_block_r <= next_block_r[stop_index];
        stop_lag_band_r <= cfg_r[stop_index].band;
      end
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev = ev_r;
  assign o_irq_error_stop = irq_error_stop_r;

  // Write-back grant, one lane a cycle
  always_comb begin
    wb_grant = '0;
    wb_grant_valid = 1'b0;
    for (int offset = NUM_LN - 1; offset >= 0; offset--) begin
      int lane;
      lane = int'(wb_pointer_r) + offset;
      if (lane >= NUM_LN) lane = lane - NUM_LN;
      if (i_wb_valid[lane]) begin
        wb_grant = LN_IDX_W'(unsigned'(lane));
        wb_grant_valid = 1'b1;
      end
    end
    for (int lane = 0; lane < NUM_LN; lane++) begin
      o_wb_ready[lane] = wb_grant_valid && int'(wb_grant) == lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pointer_r <= '0;
      wb_valid_r <= 1'b0;
      wb_r <= '0;
      wrsp_valid_r <= 1'b0;
      wrsp_r <= '0;
      pick_pointer_r <= '0;
      stop_pointer_r <= '0;
    end else begin
      wb_valid_r <= wb_grant_valid;
      if (wb_grant_valid) begin
        wb_r <= i_wb[wb_grant];
        wb_pointer_r <= (int'(wb_grant) == NUM_LN - 1) ? '0 : wb_grant + 1'b1;
      end
      wrsp_valid_r <= i_wrsp_valid;
      if (i_wrsp_valid) begin
        wrsp_r <= i_wrsp;
      end
      if (pick_valid) begin
        pick_pointer_r <= next_pointer(pick_index);
      end
      if (stop_fire) begin
        stop_pointer_r <= next_pointer(stop_index);
      end
    end
  end

  // A write-back of an older run cannot happen while stops wait for the lane,
  // but it is dropped rather than trusted.
  assign wb_current = wb_valid_r && state_r[CH_IDX_W'(wb_r.ch)] == CH_ACTIVE &&
      on_lane_r[CH_IDX_W'(wb_r.ch)] && wb_r.ctx.gen == gen_r[CH_IDX_W'(wb_r.ch)];
  assign wb_pend_match = pend_valid_r[CH_IDX_W'(wb_r.ch)] &&
      pend_apply_r[CH_IDX_W'(wb_r.ch)] == wb_r.gate_block;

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
      .i_raddr(CH_IDX_W'(p_ch_r)),
      .o_rdata(ram_rdata)
  );

  // Channel next state; every cause that can meet on one channel is resolved
  // here, in the order of the statements below.
  always_comb begin
    for (int channel = 0; channel < NUM_CH; channel++) begin
      logic wb_hit;
      logic wrsp_hit;
      logic wrsp_take;
      logic wrsp_loop;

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
      pend_valid_nxt[channel] = pend_valid_r[channel];
      pend_stop_nxt[channel] = pend_stop_r[channel];
      pend_apply_nxt[channel] = pend_apply_r[channel];
      pend_words_nxt[channel] = pend_words_r[channel];
      gate_armed_nxt[channel] = gate_armed_r[channel];
      gate_block_nxt[channel] = gate_block_r[channel];

      wb_hit = wb_current && wb_r.ch == ch_t'(channel);
      wrsp_hit = wrsp_valid_r && wrsp_r.ch == ch_t'(channel) &&
          state_r[channel] == CH_ACTIVE && wrsp_r.gen == gen_r[channel];
      wrsp_loop = wrsp_r.src == WSRC_LOOP;
      wrsp_take = wrsp_hit && (wrsp_loop ? cfg_r[channel].mode == MODE_CLOSED :
          (wrsp_r.src != WSRC_START && cfg_r[channel].mode != MODE_CLOSED));

      // Error stops
      if (state_r[channel] == CH_ACTIVE && band_lost[channel] && !err_r[channel]) begin
        err_nxt[channel] = 1'b1;
        err_reason_nxt[channel] = STOP_INPUT_LOST;
      end else if (lag_trip[channel]) begin
        err_nxt[channel] = 1'b1;
        err_reason_nxt[channel] = STOP_OVERRUN;
      end

      // Lane write-back
      if (wb_hit) begin
        on_lane_nxt[channel] = 1'b0;
        stale_nxt[channel]   = 1'b1;
        if (wb_r.abandoned) begin
          if (!err_nxt[channel]) begin
            err_nxt[channel] = 1'b1;
            err_reason_nxt[channel] = STOP_OVERRUN;
          end
        end else begin
          next_block_nxt[channel] = wb_r.block + 1'b1;
          if (wb_r.gate_arm && cfg_r[channel].mode == MODE_CLOSED && !wb_pend_match) begin
            gate_armed_nxt[channel] = 1'b1;
            gate_block_nxt[channel] = wb_r.gate_block;
          end
        end
      end

      // Dispatch takes a due update with it
      if (pick_onehot[channel]) begin
        on_lane_nxt[channel] = 1'b1;
        if (pend_due_r[channel]) begin
          pend_valid_nxt[channel] = 1'b0;
        end
      end

      // Pending update from the NCO bank; a newer one replaces the old
      if (wrsp_take) begin
        stale_nxt[channel] = 1'b1;
        pend_valid_nxt[channel] = 1'b1;
        pend_stop_nxt[channel] = wrsp_r.stop;
        pend_apply_nxt[channel] = wrsp_r.apply_block;
        pend_words_nxt[channel] = wrsp_r.words;
        if (wrsp_loop) begin
          gate_armed_nxt[channel] = 1'b0;
        end
      end

      // Host commands
      if (cmd_stop_valid && cmd_stop_ch == ch_t'(channel)) begin
        stale_nxt[channel] = 1'b1;
        stop_valid_nxt[channel] = 1'b1;
        stop_block_nxt[channel] = cmd_stop_block;
      end
      if (cmd_pend_clear_valid && cmd_hold_ch == ch_t'(channel)) begin
        stale_nxt[channel] = 1'b1;
        pend_valid_nxt[channel] = 1'b0;
      end

      // Stop event written
      if (stop_onehot[channel]) begin
        state_nxt[channel] = CH_DRAINING;
        last_reason_nxt[channel] = stop_reason;
        err_nxt[channel] = 1'b0;
        stop_valid_nxt[channel] = 1'b0;
        pend_valid_nxt[channel] = 1'b0;
        gate_armed_nxt[channel] = 1'b0;
      end

      // Stop event has left the chain
      if (i_released_valid && i_released_ch == ch_t'(channel) &&
          state_r[channel] == CH_DRAINING) begin
        state_nxt[channel] = CH_IDLE;
      end

      // Start accepted; the context and start event follow
      if (cmd_accept_valid && cmd_accept_ch == ch_t'(channel)) begin
        state_nxt[channel] = CH_ACTIVE;
        gen_nxt[channel] = cmd_accept_gen;
        cfg_nxt[channel] = cmd_accept_cfg;
        next_block_nxt[channel] = cmd_accept_block;
        init_nxt[channel] = 1'b1;
        on_lane_nxt[channel] = 1'b0;
        stale_nxt[channel] = 1'b1;
        err_nxt[channel] = 1'b0;
        stop_valid_nxt[channel] = 1'b0;
        pend_valid_nxt[channel] = 1'b0;
        gate_armed_nxt[channel] = 1'b0;
      end
      if (start_ev_done && ev_r.ch == ch_t'(channel)) begin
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

  // Dispatch pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      p_ch_r <= '0;
      p_lane_r <= '0;
      p_block_r <= '0;
      p_band_r <= '0;
      p_apply_r <= 1'b0;
      p_words_r <= '0;
      r_valid_r <= 1'b0;
      r_ch_r <= '0;
      r_lane_r <= '0;
      r_block_r <= '0;
      r_apply_r <= 1'b0;
      r_words_r <= '0;
      dispatch_lag_valid_r <= 1'b0;
      dispatch_lag_r <= '0;
      for (int lane = 0; lane < NUM_LN; lane++) begin
        disp_valid_r[lane] <= 1'b0;
        disp_r[lane] <= '0;
      end
    end else begin
      p_valid_r <= pick_valid;
      if (pick_valid) begin
        p_ch_r <= ch_t'(pick_index);
        p_lane_r <= pick_lane;
        p_block_r <= next_block_r[pick_index];
        p_band_r <= cfg_r[pick_index].band;
        p_apply_r <= pend_due_r[pick_index];
        p_words_r <= pend_words_r[pick_index];
      end

      r_valid_r <= p_valid_r;
      dispatch_lag_valid_r <= p_valid_r;
      if (p_valid_r) begin
        r_ch_r <= p_ch_r;
        r_lane_r <= p_lane_r;
        r_block_r <= p_block_r;
        r_apply_r <= p_apply_r;
        r_words_r <= p_words_r;
        dispatch_lag_r <= writer_r[(NUM_BD>1)?p_band_r : 1'b0] - p_block_r;
      end

      for (int lane = 0; lane < NUM_LN; lane++) begin
        if (disp_valid_r[lane] && i_disp_ready[lane]) begin
          disp_valid_r[lane] <= 1'b0;
        end
      end
      if (r_valid_r) begin
        disp_valid_r[r_lane_r] <= 1'b1;
        disp_r[r_lane_r].ch <= r_ch_r;
        disp_r[r_lane_r].block <= r_block_r;
        disp_r[r_lane_r].ctx <= ram_rdata;
        if (r_apply_r) begin
          disp_r[r_lane_r].ctx.words <= r_words_r;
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

  // Lag of an OVERRUN stop, one cycle after the stop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_lag_valid_r <= 1'b0;
      stop_lag_r <= '0;
    end else begin
      stop_lag_valid_r <= stop_lag_pending_r;
      if (stop_lag_pending_r) begin
        stop_lag_r <= writer_r[(NUM_BD>1)?stop_lag_band_r : 1'b0] - stop_lag_block_r;
      end
    end
  end

  always_comb begin
    lag_valid = dispatch_lag_valid_r || stop_lag_valid_r;
    lag_value = dispatch_lag_r;
    if (stop_lag_valid_r && (!dispatch_lag_valid_r || stop_lag_r > dispatch_lag_r)) begin
      lag_value = stop_lag_r;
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
        logic add;
        logic remove;
        add = cmd_accept_valid && int'(cmd_accept_cfg.band) == band;
        remove = i_released_valid && state_r[CH_IDX_W'(i_released_ch)] == CH_DRAINING &&
            int'(cfg_r[CH_IDX_W'(i_released_ch)].band) == band;
        if (add && !remove) begin
          band_count_r[band] <= band_count_r[band] + 1'b1;
        end else if (remove && !add) begin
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
      .i_ch_state        (state_r),
      .i_ch_gen          (gen_r),
      .i_ch_cfg          (cfg_r),
      .i_ch_next_block   (next_block_r),
      .i_ch_last_reason  (last_reason_r),
      .i_ch_pend_valid   (pend_valid_r),
      .i_ch_pend_apply   (pend_apply_r),
      .i_writer_block    (writer_r),
      .i_band_count      (band_count_r),
      .i_any_admitted    (any_admitted_r),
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
      .o_update_delay    (o_update_delay),
      .o_irq_cmd_refused (o_irq_cmd_refused)
  );

  // Assertions
`ifndef SYNTHESIS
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
      @(posedge i_clk) disable iff (!i_rst_n)
        lane_waiting_last |-> disp_valid_r[lane] && disp_r[lane] == lane_disp_last;
    endproperty
    a_disp_held :
    assert property (p_disp_held);
  end

  property p_ev_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
        o_ev
    );
  endproperty
  a_ev_held :
  assert property (p_ev_held);

  // A picked channel is off the lanes, below the writer and inside the guard
  property p_pick_in_window;
    @(posedge i_clk) disable iff (!i_rst_n)
      pick_valid |-> !on_lane_r[pick_index] &&
        next_block_r[pick_index] < writer_r[(NUM_BD>1)?cfg_r[pick_index].band : 1'b0] &&
        next_block_r[pick_index] + GUARD_BLOCKS >=
        writer_r[(NUM_BD>1)?cfg_r[pick_index].band : 1'b0];
  endproperty
  a_pick_in_window :
  assert property (p_pick_in_window);

  // A write-back belongs to the block on the lane
  property p_wb_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
      wb_valid_r |-> wb_current && wb_r.block == next_block_r[CH_IDX_W'(wb_r.ch)];
  endproperty
  a_wb_matches :
  assert property (p_wb_matches);

  // Gate arms come only for closed-loop channels
  property p_gate_closed_loop;
    @(posedge i_clk) disable iff (!i_rst_n)
      wb_valid_r && wb_r.gate_arm |-> cfg_r[CH_IDX_W'(wb_r.ch)].mode == MODE_CLOSED;
  endproperty
  a_gate_closed_loop :
  assert property (p_gate_closed_loop);

  for (genvar channel = 0; channel < NUM_CH; channel++) begin : g_channel_checks
    block_t channel_block;
    logic   channel_accept;
    assign channel_block  = next_block_r[channel];
    assign channel_accept = cmd_accept_valid && cmd_accept_ch == ch_t'(channel);

    // The block counter moves only by one at a write-back or to the start block
    // (registered copies again instead of $past)
    block_t channel_block_last;
    logic   channel_accept_last;
    always_ff @(posedge i_clk) begin
      channel_block_last  <= channel_block;
      channel_accept_last <= channel_accept;
    end

    property p_block_steps;
      @(posedge i_clk) disable iff (!i_rst_n)
        channel_block != channel_block_last |->
        channel_accept_last || channel_block == channel_block_last + 1'b1;
    endproperty
    a_block_steps :
    assert property (p_block_steps);

    // Never picked twice
    property p_single_lane;
      @(posedge i_clk) disable iff (!i_rst_n) pick_onehot[channel] |-> !on_lane_r[channel];
    endproperty
    a_single_lane :
    assert property (p_single_lane);

    // Stops wait for the lane
    property p_stop_off_lane;
      @(posedge i_clk) disable iff (!i_rst_n) stop_onehot[channel] |-> !on_lane_r[channel];
    endproperty
    a_stop_off_lane :
    assert property (p_stop_off_lane);

    // Released only while draining
    property p_release_draining;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_released_valid && i_released_ch == ch_t'(channel) |-> state_r[channel] == CH_DRAINING;
    endproperty
    a_release_draining :
    assert property (p_release_draining);
  end

  property p_no_pick_and_stop;
    @(posedge i_clk) disable iff (!i_rst_n) (pick_onehot & stop_onehot) == '0;
  endproperty
  a_no_pick_and_stop :
  assert property (p_no_pick_and_stop);
`endif

endmodule
