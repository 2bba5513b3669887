// Loop processor
//
// Events are taken one at a time. The channel's loop state is read from a RAM,
// a dump is added to the coherent sums (after sign removal for a calibration
// channel), and when a window closes a fixed schedule of steps drives the shared
// CORDIC, the shared multiplier and the step modules (loop filter, C/N0, or the
// calibration solve). The state is written back, the event leaves with its
// annotation and a closed-loop dump leaves its one NCO update. A dump that the
// pulse blanker emptied too far is coasted like one in the calibration
// interval, and the channel remembers it for the annotation of its next latch.
module jsh_loop_proc
  import jsh_pkg::*;
  import jsh_loop_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  reg_req_t                        i_reg_req,
    output reg_rsp_t                        o_reg_rsp,
    input  logic                            i_ev_valid,
    input  event_t                          i_ev,
    output logic                            o_ev_ready,
    output logic                            o_cev_valid,
    output chain_event_t                    o_cev,
    input  logic                            i_cev_ready,
    output logic                            o_upd_valid,
    output nco_update_t                     o_upd,
    input  logic                            i_upd_ready,
    input  logic         [NUM_PROFILES-1:0] i_profile_in_use,
    input  logic                            i_sym_valid,
    input  sym_switch_t                     i_sym,
    input  logic         [   NUM_BANDS-1:0] i_cal_active,
    input  sidx_t                           i_cal_start     [NUM_BANDS],
    input  sidx_t                           i_cal_end       [NUM_BANDS],
    input  logic         [             3:0] i_cal_epoch0    [NUM_BANDS],
    input  logic         [   NUM_BANDS-1:0] i_cal_first_odd,
    input  cal_coef_t                       i_cal_c1        [NUM_BANDS][NUM_SLOTS],
    input  cal_coef_t                       i_cal_c3        [NUM_BANDS][NUM_SLOTS],
    output logic                            o_cal_valid,
    output cal_result_t                     o_cal_result
);

  localparam int CH_BITS = $clog2(NUM_CHANNELS);
  localparam int STATE_W = $bits(loop_state_t);

  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_READ,
    SQ_PREP,
    SQ_CALC,
    SQ_WRITE,
    SQ_EMIT
  } seq_e;

  // Registers
  coef_t coef_r[NUM_PROFILES][NUM_COEFS];
  logic [31:0] cn0_lost_r;
  logic [15:0] lost_ms_r;
  logic [31:0] plock_r;
  logic [31:0] flock_r;
  logic reg_ram_req;
  logic [CH_BITS-1:0] reg_ram_ch;
  logic reg_ram_grant;
  logic [31:0] reg_state_word;
  logic [31:0] reg_doppler_word;
  logic [NUM_CHANNELS-1:0] active_r;
  logic [NUM_CHANNELS-1:0] started_r;

  jsh_loop_regs #(
      .COEF_W   (COEF_W),
      .NUM_COEFS(NUM_COEFS)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_req       (i_reg_req),
      .o_reg_rsp       (o_reg_rsp),
      .i_profile_in_use(i_profile_in_use),
      .o_coef          (coef_r),
      .o_cn0_lost      (cn0_lost_r),
      .o_lost_ms       (lost_ms_r),
      .o_plock         (plock_r),
      .o_flock         (flock_r),
      .o_ram_req       (reg_ram_req),
      .o_ram_ch        (reg_ram_ch),
      .i_ram_grant     (reg_ram_grant),
      .i_started       (started_r),
      .i_state_word    (reg_state_word),
      .i_doppler_word  (reg_doppler_word)
  );

  // Sequencer
  seq_e seq_r;
  event_t ev_r;
  loop_state_t st_r;
  logic [STEP_W-1:0] step_r;
  logic [7:0] busy_cycles_r;
  logic known_r;
  logic sw_hit_r;
  logic sw_defer_r;
  logic sw_drop_r;
  logic pll_before_r;
  logic [3:0] nw_r;
  logic close_r;
  logic calc_r;
  logic cal_calc_r;
  logic coasted_r;
  logic blanked_r;
  logic send_upd_r;

  // Output registers
  logic cev_valid_r;
  chain_event_t cev_r;
  logic upd_valid_r;
  nco_update_t upd_r;

  // State RAM
  logic ram_we;
  logic [CH_BITS-1:0] ram_waddr;
  logic [STATE_W-1:0] ram_wdata;
  logic ram_re;
  logic [CH_BITS-1:0] ram_raddr;
  logic [STATE_W-1:0] ram_rdata;

  jsh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // Channel register reads
  loop_state_t ram_state;

  assign ram_state = loop_state_t'(ram_rdata);
  assign reg_state_word = {
    ram_state.cn0,
    4'b0,
    ram_state.coh,
    2'b0,
    ram_state.synced,
    ram_state.code_lock,
    ram_state.freq_lock,
    ram_state.phase_lock,
    ram_state.trk
  };
  assign reg_doppler_word = ram_state.doppler;

  // Event decode
  logic [CH_BITS-1:0] ev_ch;
  logic [CH_BITS-1:0] in_ch;
  // Only the Doppler and code correction of the start payload concern the loop
  /* verilator lint_off UNUSEDSIGNAL */
  start_payload_t start_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  corr_acc_t dump_acc;

  assign ev_ch = CH_BITS'(ev_r.ch);
  assign in_ch = CH_BITS'(i_ev.ch);
  assign start_payload = start_payload_t'(ev_r.payload[$bits(start_payload_t)-1:0]);
  assign dump_acc = corr_acc_t'(ev_r.payload);

  // The sequencer owns the RAM read port in the cycle it takes an event, so a
  // channel register read waits for a cycle without one
  logic seq_take;

  // Enables stay known before the first reset edge, as the RAM wrapper checks
  assign seq_take = i_rst_n && (seq_r == SQ_IDLE) && i_ev_valid;
  assign reg_ram_grant = i_rst_n && reg_ram_req && !seq_take;

  assign o_ev_ready = seq_take;

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = '0;
    if (seq_take) begin
      ram_re    = 1'b1;
      ram_raddr = in_ch;
    end else if (reg_ram_grant) begin
      ram_re    = 1'b1;
      ram_raddr = reg_ram_ch;
    end
  end

  // Symbol switches and coasting
  logic sw_hit_now;
  logic sw_defer_now;
  logic sw_drop_now;
  logic [3:0] coh_next;
  logic sw_sync;
  logic sync_rearm;
  logic [3:0] rearm_coh;
  logic coast_hit;
  logic [3:0] cal_epoch0;

  jsh_loop_window u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sym_valid    (i_sym_valid),
      .i_sym          (i_sym),
      .i_cal_active   (i_cal_active),
      .i_cal_start    (i_cal_start),
      .i_cal_end      (i_cal_end),
      .i_cal_epoch0   (i_cal_epoch0),
      .i_take         (seq_take),
      .i_take_ch      (in_ch),
      .i_ch           (ev_ch),
      .i_gen          (ev_r.gen),
      .i_epoch        (ev_r.epoch),
      .i_band         (ev_r.band),
      .i_sample       (ev_r.sample),
      .i_prev_sample  (st_r.prev_sample),
      .i_hold_sync    ((st_r.mode == MODE_CLOSED) && (st_r.trk != TRK_PLL || st_r.loss != '0)),
      .i_release      ((seq_r == SQ_WRITE) && (sw_hit_r || sw_defer_r || sw_drop_r)),
      .i_release_defer(sw_defer_r),
      .i_rearm        (sync_rearm),
      .i_rearm_coh    (rearm_coh),
      .o_hit          (sw_hit_now),
      .o_defer        (sw_defer_now),
      .o_drop         (sw_drop_now),
      .o_coh          (coh_next),
      .o_sync         (sw_sync),
      .o_coast        (coast_hit),
      .o_cal_epoch0   (cal_epoch0)
  );

  // Blanked share of a dump, judged from the registered event in the read
  // cycle so that the adds and compares stay off the decision path
  logic tracking;
  logic calibrating;
  logic blank_heavy;
  logic blank_half;
  logic blank_cut_r;
  logic blank_coast;
  logic coast;

  blank_counts_t dump_blank;
  logic [BLANK_COUNT_W:0] blanked_total;
  logic [BLANK_COUNT_W:0] samples_total;

  assign dump_blank = ev_r.blank;
  assign blanked_total = {1'b0, dump_blank.first_blanked} + {1'b0, dump_blank.second_blanked};
  assign samples_total = {1'b0, dump_blank.first_samples} + {1'b0, dump_blank.second_samples};
  assign blank_heavy = {blanked_total, 1'b0} > {1'b0, samples_total};
  assign blank_half = (dump_blank.first_samples != '0 && dump_blank.first_blanked == dump_blank.first_samples) ||
      (dump_blank.second_samples != '0 && dump_blank.second_blanked == dump_blank.second_samples);

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_READ) begin
      blank_cut_r <= (ev_r.kind == EV_DUMP) && (blank_heavy || blank_half);
    end
  end

  assign blank_coast = blank_cut_r && !calibrating;
  assign coast = coast_hit || blank_coast;

  // Running flag of the event channel, read through a decode to stay inside
  // the array
  logic [NUM_CHANNELS-1:0] ev_hot;
  logic ev_active;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ev_hot[c] = CH_BITS'(c) == ev_ch;
    end
  end

  assign ev_active = |(active_r & ev_hot);

  // Dump sums and window close
  logic close_now;
  logic ev_ok;
  loop_state_t st_summed;

  always_comb begin
    st_summed = st_r;
    st_summed.e_i = st_r.e_i + SUM_W'(dump_acc.e_i);
    st_summed.e_q = st_r.e_q + SUM_W'(dump_acc.e_q);
    st_summed.p_i = st_r.p_i + SUM_W'(dump_acc.p_i);
    st_summed.p_q = st_r.p_q + SUM_W'(dump_acc.p_q);
    st_summed.l_i = st_r.l_i + SUM_W'(dump_acc.l_i);
    st_summed.l_q = st_r.l_q + SUM_W'(dump_acc.l_q);
    st_summed.n_i = st_r.n_i + SUM_W'(dump_acc.n_i);
    st_summed.n_q = st_r.n_q + SUM_W'(dump_acc.n_q);
    st_summed.count = st_r.count + 4'd1;
    st_summed.win_coasted = st_r.win_coasted | coast;
    st_summed.last_blanked = blank_coast;
    st_summed.prev_sample = ev_r.sample;
  end

  assign close_now = sw_hit_now || (st_summed.count >= st_r.coh);
  assign ev_ok = (ev_r.kind == EV_START) || (known_r && ev_r.gen == st_r.gen);
  assign tracking = (st_r.trk != TRK_CAL) && (st_r.trk != TRK_LOST);
  assign calibrating = (st_r.trk == TRK_CAL);

  // Window calculation
  loop_state_t cal_summed;
  logic cal_close;
  loop_state_t calc_state;
  logic calc_busy;

  jsh_loop_calc u_calc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_calc      (seq_r == SQ_CALC),
      .i_cal       (cal_calc_r),
      .i_step      (step_r),
      .i_state     (st_r),
      .i_dump      (dump_acc),
      .i_epoch     (ev_r.epoch),
      .i_ch        (ev_r.ch),
      .i_nw        (nw_r),
      .i_coef      (coef_r),
      .i_plock     (plock_r),
      .i_flock     (flock_r),
      .i_cn0_lost  (cn0_lost_r),
      .i_lost_ms   (lost_ms_r),
      .i_first_odd (i_cal_first_odd),
      .i_c1        (i_cal_c1),
      .i_c3        (i_cal_c3),
      .o_cal_summed(cal_summed),
      .o_cal_close (cal_close),
      .o_state     (calc_state),
      .o_busy      (calc_busy),
      .o_cal_valid (o_cal_valid),
      .o_cal_result(o_cal_result)
  );

  // State after the event, as written back and annotated
  loop_state_t st_final;

  always_comb begin
    st_final = st_r;
    if (close_r) begin
      st_final.e_i = '0;
      st_final.e_q = '0;
      st_final.p_i = '0;
      st_final.p_q = '0;
      st_final.l_i = '0;
      st_final.l_q = '0;
      st_final.n_i = '0;
      st_final.n_q = '0;
      st_final.count = '0;
      st_final.win_coasted = 1'b0;
      if (!calc_r) begin
        st_final.prev_valid = 1'b0;
      end
      if (sw_hit_r) begin
        st_final.coh = sw_sync ? coh_next : 4'd1;
        st_final.synced = sw_sync;
      end
    end

    // A closed-loop channel that leaves PLL goes back to 1 ms windows, and its sync
    // switch waits at the next symbol for PLL again
    rearm_coh = st_final.coh;
    sync_rearm = (seq_r == SQ_WRITE) && calc_r && pll_before_r && st_final.trk != TRK_PLL &&
        st_final.synced;
    if (sync_rearm) begin
      st_final.coh = 4'd1;
      st_final.synced = 1'b0;
    end
  end

  loop_ann_t ann;

  always_comb begin
    ann.state      = st_final.trk;
    ann.phase_lock = st_final.phase_lock;
    ann.freq_lock  = st_final.freq_lock;
    ann.code_lock  = st_final.code_lock;
    ann.coasted    = coasted_r;
    ann.blanked    = (ev_r.kind == EV_LATCH) ? st_r.last_blanked : blanked_r;
    ann.cn0        = st_final.cn0;
    ann.doppler    = st_final.doppler;
    ann.coh_ms     = st_final.coh;
  end

  assign ram_we = i_rst_n && (seq_r == SQ_WRITE) && (ev_r.kind == EV_START || ev_r.kind == EV_DUMP);
  assign ram_waddr = ev_ch;
  assign ram_wdata = STATE_W'(st_final);

  // Sequencer control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r       <= SQ_IDLE;
      step_r      <= '0;
      cev_valid_r <= 1'b0;
      upd_valid_r <= 1'b0;
      active_r    <= '0;
      started_r   <= '0;
    end else begin
      case (seq_r)
        SQ_IDLE: begin
          if (seq_take) begin
            seq_r <= SQ_READ;
          end
        end

        SQ_READ: seq_r <= SQ_PREP;

        SQ_PREP: begin
          step_r <= '0;
          if (!ev_ok) begin
            seq_r <= SQ_IDLE;
          end else begin
            if (ev_r.kind == EV_START) begin
              active_r[ev_ch]  <= 1'b1;
              started_r[ev_ch] <= 1'b1;
            end
            if (ev_r.kind == EV_STOP) begin
              active_r[ev_ch] <= 1'b0;
            end
            if (ev_r.kind == EV_DUMP && tracking && close_now && !st_summed.win_coasted) begin
              seq_r <= SQ_CALC;
            end else if (ev_r.kind == EV_DUMP && calibrating && cal_close) begin
              seq_r <= SQ_CALC;
            end else begin
              seq_r <= SQ_WRITE;
            end
          end
        end

        SQ_CALC: begin
          step_r <= step_r + STEP_W'(1);
          if (int'(step_r) == (cal_calc_r ? T_CAL_END : T_END)) begin
            seq_r <= SQ_WRITE;
          end
        end

        SQ_WRITE: begin
          seq_r       <= SQ_EMIT;
          cev_valid_r <= 1'b1;
          upd_valid_r <= send_upd_r;
        end

        SQ_EMIT: begin
          if (i_cev_ready) begin
            cev_valid_r <= 1'b0;
          end
          if (i_upd_ready) begin
            upd_valid_r <= 1'b0;
          end
          if ((!cev_valid_r || i_cev_ready) && (!upd_valid_r || i_upd_ready)) begin
            seq_r <= SQ_IDLE;
          end
        end

        default: seq_r <= SQ_IDLE;
      endcase
    end
  end

  // Event path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_cycles_r <= '0;
    end else if (seq_take) begin
      busy_cycles_r <= '0;
    end else if (seq_r != SQ_IDLE && seq_r != SQ_EMIT) begin
      busy_cycles_r <= busy_cycles_r + 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_take) begin
      ev_r <= i_ev;
    end

    if (seq_r == SQ_READ) begin
      st_r    <= ram_state;
      known_r <= ev_active;
    end

    // Start and dump
    if (seq_r == SQ_PREP) begin
      coasted_r    <= 1'b0;
      blanked_r    <= 1'b0;
      close_r      <= 1'b0;
      calc_r       <= 1'b0;
      cal_calc_r   <= 1'b0;
      sw_hit_r     <= 1'b0;
      sw_defer_r   <= 1'b0;
      sw_drop_r    <= 1'b0;
      pll_before_r <= (st_r.trk == TRK_PLL) && (st_r.mode == MODE_CLOSED);
      send_upd_r   <= 1'b0;
      nw_r         <= st_summed.count;
      if (ev_r.kind == EV_START) begin
        st_r              <= '0;
        st_r.gen          <= ev_r.gen;
        st_r.mode         <= ev_r.mode;
        st_r.profile      <= ev_r.profile;
        st_r.band         <= ev_r.band;
        st_r.slot         <= ev_r.slot;
        st_r.trk          <= (ev_r.mode == MODE_CAL) ? TRK_CAL : TRK_PULL_IN;
        st_r.coh          <= 4'd1;
        st_r.f_acc        <= {start_payload.doppler, 16'b0};
        st_r.c_acc        <= {start_payload.code_corr, 16'b0};
        st_r.doppler      <= start_payload.doppler;
        st_r.code_corr    <= start_payload.code_corr;
        st_r.pm           <= PM_INIT;
        st_r.fm           <= FM_INIT;
        st_r.spread_short <= SPREAD_INIT;
        st_r.spread_long  <= SPREAD_INIT;
        st_r.prev_sample  <= ev_r.sample;
        st_r.cal_epoch0   <= cal_epoch0;
      end else if (ev_r.kind == EV_DUMP && ev_ok) begin
        send_upd_r <= (st_r.mode == MODE_CLOSED);
        st_r.last_blanked <= 1'b0;
        if (tracking) begin
          coasted_r  <= coast;
          blanked_r  <= blank_coast;
          st_r       <= st_summed;
          sw_hit_r   <= sw_hit_now;
          sw_defer_r <= sw_defer_now;
          sw_drop_r  <= sw_drop_now;
          close_r    <= close_now;
          calc_r     <= close_now && !st_summed.win_coasted;
        end else if (calibrating) begin
          st_r       <= cal_summed;
          cal_calc_r <= cal_close;
        end else begin
          coasted_r         <= coast;
          blanked_r         <= blank_coast;
          st_r.last_blanked <= blank_coast;
        end
      end
    end

    // Window calculation
    if (seq_r == SQ_CALC) begin
      st_r <= calc_state;
    end

    if (seq_r == SQ_WRITE) begin
      st_r <= st_final;
    end
  end

  // Outputs
  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_WRITE) begin
      cev_r.ev          <= ev_r;
      cev_r.loop        <= ann;
      cev_r.mtm         <= '0;
      upd_r.ch          <= ev_r.ch;
      upd_r.gen         <= ev_r.gen;
      upd_r.band        <= ev_r.band;
      upd_r.slot        <= ev_r.slot;
      upd_r.doppler     <= st_final.doppler;
      upd_r.code_corr   <= st_final.code_corr;
      upd_r.apply_block <= ev_r.apply_block;
      upd_r.stop        <= (st_final.trk == TRK_LOST);
    end
  end

  assign o_cev_valid = cev_valid_r;
  assign o_cev = cev_r;
  assign o_upd_valid = upd_valid_r;
  assign o_upd = upd_r;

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

  a_event_budget :
  assert property (@(posedge i_clk) disable iff (!reset_done) busy_cycles_r <= 8'(EVENT_BUDGET));

  a_cev_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_cev_valid && !i_cev_ready |=> o_cev_valid && $stable(
      o_cev
  ));

  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ));

  // One update per closed-loop dump, leaving together with the dump
  a_upd_with_dump :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      seq_r == SQ_WRITE |=> o_upd_valid == (o_cev.ev.kind == EV_DUMP && st_r.mode == MODE_CLOSED &&
                                             st_r.gen == o_cev.ev.gen));

  a_upd_only_dump :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_upd_valid |-> o_cev.ev.kind == EV_DUMP && o_upd.ch == o_cev.ev.ch &&
                      o_upd.apply_block == o_cev.ev.apply_block);

  a_units_idle :
  assert property (@(posedge i_clk) disable iff (!reset_done) seq_r == SQ_WRITE |-> !calc_busy);

  a_blanked_is_coasted :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_cev_valid && o_cev.ev.kind == EV_DUMP && o_cev.loop.blanked |-> o_cev.loop.coasted);

  a_blanked_only_dump_latch :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_cev_valid && o_cev.loop.blanked |-> o_cev.ev.kind == EV_DUMP || o_cev.ev.kind == EV_LATCH);

  a_cal_no_update :
  assert property (@(posedge i_clk) disable iff (!reset_done) o_upd_valid |-> st_r.mode != MODE_CAL);
`endif

endmodule
