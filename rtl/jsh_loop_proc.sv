// Loop processor
//
// Events are taken one at a time. The channel's loop state is read from a RAM,
// a dump is added to the coherent sums (after sign removal for a calibration
// channel), and when a window closes a fixed schedule of steps drives the shared
// CORDIC, the shared multiplier and the step modules (loop filter, C/N0, or the
// calibration solve). The state is written back, the event leaves with its
// annotation and a closed-loop dump leaves its one NCO update.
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
    input  logic signed  [            31:0] i_cal_c1        [NUM_BANDS],
    input  logic signed  [            31:0] i_cal_c3        [NUM_BANDS],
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

  // Symbol-sync switches
  logic [NUM_CHANNELS-1:0] sw_pending_r;
  logic [NUM_CHANNELS-1:0] sw_toggle_r;
  gen_t sw_gen_r[NUM_CHANNELS];
  logic [EPOCH_W-1:0] sw_epoch_r[NUM_CHANNELS];
  logic [3:0] sw_coh_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] sw_sync_r;

  // Calibration intervals
  sidx_t cal_start_r[NUM_BANDS];
  sidx_t cal_end_r[NUM_BANDS];
  logic [NUM_BANDS-1:0] cal_valid_r;

  // Sequencer
  seq_e seq_r;
  event_t ev_r;
  loop_state_t st_r;
  logic [STEP_W-1:0] step_r;
  logic [7:0] busy_cycles_r;
  logic known_r;
  logic sw_hit_r;
  logic sw_drop_r;
  logic sw_toggle_snap_r;
  logic [3:0] nw_r;
  logic close_r;
  logic calc_r;
  logic cal_calc_r;
  logic coasted_r;
  logic send_upd_r;

  // CORDIC results
  logic signed [15:0] theta_p_r;
  logic signed [15:0] theta_h_r;
  logic signed [15:0] theta_s_r;
  logic [MAG_W-1:0] mag_p_r;
  logic [MAG_W-1:0] mag_e_r;
  logic [MAG_W-1:0] mag_l_r;
  logic [MAG_W-1:0] mag_n_r;
  logic signed [17:0] ratio_r;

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

  // Shared CORDIC
  logic cordic_valid;
  logic cordic_linear;
  logic signed [MAG_W-1:0] cordic_x;
  logic signed [MAG_W-1:0] cordic_y;
  logic [CT_W-1:0] cordic_tag;
  logic cordic_out_valid;
  logic [CT_W-1:0] cordic_out_tag;
  logic signed [15:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;
  logic signed [17:0] cordic_ratio;

  jsh_cordic #(
      .TAG_W(CT_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (cordic_valid),
      .i_linear(cordic_linear),
      .i_x     (cordic_x),
      .i_y     (cordic_y),
      .i_tag   (cordic_tag),
      .o_valid (cordic_out_valid),
      .o_tag   (cordic_out_tag),
      .o_angle (cordic_angle),
      .o_mag   (cordic_mag),
      .o_ratio (cordic_ratio)
  );

  // Shared multiplier
  logic mul_valid;
  logic signed [21:0] mul_a;
  logic [15:0] mul_m;
  logic [4:0] mul_shift;
  logic [MT_W-1:0] mul_tag;
  logic mul_out_valid;
  logic [MT_W-1:0] mul_out_tag;
  logic signed [ACC48_W-1:0] mul_p;

  jsh_loop_mul #(
      .TAG_W(MT_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    (mul_a),
      .i_m    (mul_m),
      .i_shift(mul_shift),
      .i_tag  (mul_tag),
      .o_valid(mul_out_valid),
      .o_tag  (mul_out_tag),
      .o_p    (mul_p)
  );

  // Event decode
  logic [CH_BITS-1:0] ev_ch;
  logic [CH_BITS-1:0] in_ch;
  // Only the Doppler and code correction of the start payload concern the loop
  /* verilator lint_off UNUSEDSIGNAL */
  start_payload_t start_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  corr_acc_t dump_acc;

  // Selected by compare so that the one-band build never indexes past the array
  logic [3:0] cal_epoch0;

  always_comb begin
    cal_epoch0 = i_cal_epoch0[0];
    for (int b = 1; b < NUM_BANDS; b++) begin
      if (BAND_W'(b) == ev_r.band) begin
        cal_epoch0 = i_cal_epoch0[b];
      end
    end
  end

  assign ev_ch = CH_BITS'(ev_r.ch);
  assign in_ch = CH_BITS'(i_ev.ch);
  assign start_payload = start_payload_t'(ev_r.payload[$bits(start_payload_t)-1:0]);
  assign dump_acc = corr_acc_t'(ev_r.payload);

  // Calibration interval check
  logic coast_hit;

  always_comb begin
    coast_hit = 1'b0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (BAND_W'(b) == ev_r.band && cal_valid_r[b] && st_r.prev_sample < cal_end_r[b] &&
          ev_r.sample > cal_start_r[b]) begin
        coast_hit = 1'b1;
      end
    end
  end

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

  // Dump sums and window close
  logic [3:0] coh_next;
  logic close_now;
  logic sw_match;
  logic sw_hit_now;
  logic sw_drop_now;
  logic ev_ok;
  logic tracking;
  logic calibrating;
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
    st_summed.win_coasted = st_r.win_coasted | coast_hit;
    st_summed.prev_sample = ev_r.sample;
  end

  assign sw_match = sw_pending_r[ev_ch] && sw_gen_r[ev_ch] == ev_r.gen;
  assign sw_hit_now = sw_match && sw_epoch_r[ev_ch] == ev_r.epoch;
  assign sw_drop_now = sw_match && sw_epoch_r[ev_ch] < ev_r.epoch;
  assign close_now = sw_hit_now || (st_summed.count >= st_r.coh);
  assign ev_ok = (ev_r.kind == EV_START) || (known_r && ev_r.gen == st_r.gen);
  assign tracking = (st_r.trk != TRK_CAL) && (st_r.trk != TRK_LOST);
  assign calibrating = (st_r.trk == TRK_CAL);

  always_comb begin
    coh_next = sw_coh_r[ev_ch];
    if (coh_next == 4'd0 || coh_next > 4'd10) begin
      coh_next = 4'd1;
    end
  end

  // Calibration sums and solve
  loop_state_t cal_summed;
  logic cal_close;
  logic cal_cordic_valid;
  logic cal_cordic_linear;
  logic signed [MAG_W-1:0] cal_cordic_x;
  logic signed [MAG_W-1:0] cal_cordic_y;
  logic [CT_W-1:0] cal_cordic_tag;
  logic cal_mul_valid;
  logic signed [21:0] cal_mul_a;
  logic [15:0] cal_mul_m;
  logic [4:0] cal_mul_shift;
  logic [MT_W-1:0] cal_mul_tag;

  jsh_loop_cal u_cal (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (st_r),
      .i_dump         (dump_acc),
      .i_epoch        (ev_r.epoch),
      .i_ch           (ev_r.ch),
      .i_first_odd    (i_cal_first_odd),
      .i_c1           (i_cal_c1),
      .i_c3           (i_cal_c3),
      .i_calc         (seq_r == SQ_CALC && cal_calc_r),
      .i_step         (step_r),
      .i_theta_p      (theta_p_r),
      .i_mag_e        (mag_e_r),
      .i_mag_l        (mag_l_r),
      .i_ratio        (ratio_r),
      .i_mul_valid    (mul_out_valid),
      .i_mul_tag      (mul_out_tag),
      .i_mul_p        (mul_p),
      .o_summed       (cal_summed),
      .o_close        (cal_close),
      .o_cordic_valid (cal_cordic_valid),
      .o_cordic_linear(cal_cordic_linear),
      .o_cordic_x     (cal_cordic_x),
      .o_cordic_y     (cal_cordic_y),
      .o_cordic_tag   (cal_cordic_tag),
      .o_mul_valid    (cal_mul_valid),
      .o_mul_a        (cal_mul_a),
      .o_mul_m        (cal_mul_m),
      .o_mul_shift    (cal_mul_shift),
      .o_mul_tag      (cal_mul_tag),
      .o_cal_valid    (o_cal_valid),
      .o_cal_result   (o_cal_result)
  );

  // Loop filter and C/N0 steps
  logic track_calc;
  loop_state_t filter_state;
  loop_state_t calc_state;
  logic filter_cordic_valid;
  logic filter_cordic_linear;
  logic signed [MAG_W-1:0] filter_cordic_x;
  logic signed [MAG_W-1:0] filter_cordic_y;
  logic [CT_W-1:0] filter_cordic_tag;
  logic filter_mul_valid;
  logic signed [21:0] filter_mul_a;
  logic [15:0] filter_mul_m;
  logic [4:0] filter_mul_shift;
  logic [MT_W-1:0] filter_mul_tag;
  logic cn0_mul_valid;
  logic signed [21:0] cn0_mul_a;
  logic [15:0] cn0_mul_m;
  logic [4:0] cn0_mul_shift;
  logic [MT_W-1:0] cn0_mul_tag;

  assign track_calc = (seq_r == SQ_CALC) && !cal_calc_r;

  jsh_loop_filter u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_calc         (track_calc),
      .i_step         (step_r),
      .i_state        (st_r),
      .i_dump         (dump_acc),
      .i_nw           (nw_r),
      .i_coef         (coef_r),
      .i_plock        (plock_r),
      .i_flock        (flock_r),
      .i_theta_p      (theta_p_r),
      .i_theta_h      (theta_h_r),
      .i_theta_s      (theta_s_r),
      .i_mag_e        (mag_e_r),
      .i_mag_l        (mag_l_r),
      .i_ratio        (ratio_r),
      .i_mul_valid    (mul_out_valid),
      .i_mul_tag      (mul_out_tag),
      .i_mul_p        (mul_p),
      .o_cordic_valid (filter_cordic_valid),
      .o_cordic_linear(filter_cordic_linear),
      .o_cordic_x     (filter_cordic_x),
      .o_cordic_y     (filter_cordic_y),
      .o_cordic_tag   (filter_cordic_tag),
      .o_mul_valid    (filter_mul_valid),
      .o_mul_a        (filter_mul_a),
      .o_mul_m        (filter_mul_m),
      .o_mul_shift    (filter_mul_shift),
      .o_mul_tag      (filter_mul_tag),
      .o_state        (filter_state)
  );

  // The C/N0 steps see the filter's updates of the same cycle. The two modules
  // own disjoint fields, and the one they share (trk) changes at different steps.
  jsh_loop_cn0 u_cn0 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_calc     (track_calc),
      .i_step     (step_r),
      .i_state    (filter_state),
      .i_nw       (nw_r),
      .i_cn0_lost (cn0_lost_r),
      .i_lost_ms  (lost_ms_r),
      .i_mag_p    (mag_p_r),
      .i_mag_n    (mag_n_r),
      .i_mul_valid(mul_out_valid),
      .i_mul_tag  (mul_out_tag),
      .i_mul_p    (mul_p),
      .o_mul_valid(cn0_mul_valid),
      .o_mul_a    (cn0_mul_a),
      .o_mul_m    (cn0_mul_m),
      .o_mul_shift(cn0_mul_shift),
      .o_mul_tag  (cn0_mul_tag),
      .o_state    (calc_state)
  );

  // Unit issue
  always_comb begin
    cordic_valid  = filter_cordic_valid | cal_cordic_valid;
    cordic_linear = filter_cordic_linear;
    cordic_x      = filter_cordic_x;
    cordic_y      = filter_cordic_y;
    cordic_tag    = filter_cordic_tag;
    if (cal_cordic_valid) begin
      cordic_linear = cal_cordic_linear;
      cordic_x      = cal_cordic_x;
      cordic_y      = cal_cordic_y;
      cordic_tag    = cal_cordic_tag;
    end

    mul_valid = filter_mul_valid | cn0_mul_valid | cal_mul_valid;
    mul_a     = filter_mul_a;
    mul_m     = filter_mul_m;
    mul_shift = filter_mul_shift;
    mul_tag   = filter_mul_tag;
    if (cn0_mul_valid) begin
      mul_a     = cn0_mul_a;
      mul_m     = cn0_mul_m;
      mul_shift = cn0_mul_shift;
      mul_tag   = cn0_mul_tag;
    end else if (cal_mul_valid) begin
      mul_a     = cal_mul_a;
      mul_m     = cal_mul_m;
      mul_shift = cal_mul_shift;
      mul_tag   = cal_mul_tag;
    end
  end

  // CORDIC results
  always_ff @(posedge i_clk) begin
    if (cordic_out_valid) begin
      case (cordic_out_tag)
        CT_P: begin
          theta_p_r <= cordic_angle;
          mag_p_r   <= cordic_mag;
        end
        CT_E: mag_e_r <= cordic_mag;
        CT_L: mag_l_r <= cordic_mag;
        CT_N: mag_n_r <= cordic_mag;
        CT_H: theta_h_r <= cordic_angle;
        CT_S: theta_s_r <= cordic_angle;
        default: ratio_r <= cordic_ratio;
      endcase
    end
  end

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
        st_final.coh = sw_sync_r[ev_ch] ? coh_next : 4'd1;
        st_final.synced = sw_sync_r[ev_ch];
      end
    end
  end

  loop_ann_t ann;

  always_comb begin
    ann.state      = st_final.trk;
    ann.phase_lock = st_final.phase_lock;
    ann.freq_lock  = st_final.freq_lock;
    ann.code_lock  = st_final.code_lock;
    ann.coasted    = coasted_r;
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
      seq_r        <= SQ_IDLE;
      step_r       <= '0;
      cev_valid_r  <= 1'b0;
      upd_valid_r  <= 1'b0;
      active_r     <= '0;
      started_r    <= '0;
      sw_pending_r <= '0;
      sw_toggle_r  <= '0;
    end else begin
      if (i_sym_valid && 32'(i_sym.ch) < NUM_CHANNELS) begin
        sw_pending_r[CH_BITS'(i_sym.ch)] <= 1'b1;
        sw_toggle_r[CH_BITS'(i_sym.ch)]  <= ~sw_toggle_r[CH_BITS'(i_sym.ch)];
      end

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
          // A switch that arrived while this event was in flight stays pending
          if ((sw_hit_r || sw_drop_r) && sw_toggle_r[ev_ch] == sw_toggle_snap_r &&
              !(i_sym_valid && CH_BITS'(i_sym.ch) == ev_ch)) begin
            sw_pending_r[ev_ch] <= 1'b0;
          end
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

  // Switch and calibration inputs
  always_ff @(posedge i_clk) begin
    if (i_sym_valid && 32'(i_sym.ch) < NUM_CHANNELS) begin
      sw_gen_r[CH_BITS'(i_sym.ch)]   <= i_sym.gen;
      sw_epoch_r[CH_BITS'(i_sym.ch)] <= i_sym.epoch;
      sw_coh_r[CH_BITS'(i_sym.ch)]   <= i_sym.coh_ms;
      sw_sync_r[CH_BITS'(i_sym.ch)]  <= i_sym.sync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_valid_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (i_cal_active[b]) begin
          cal_valid_r[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (i_cal_active[b]) begin
        cal_start_r[b] <= i_cal_start[b];
        cal_end_r[b]   <= i_cal_end[b];
      end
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
      ev_r             <= i_ev;
      sw_toggle_snap_r <= sw_toggle_r[in_ch];
    end

    if (seq_r == SQ_READ) begin
      st_r    <= ram_state;
      known_r <= active_r[ev_ch];
    end

    // Start and dump
    if (seq_r == SQ_PREP) begin
      coasted_r  <= 1'b0;
      close_r    <= 1'b0;
      calc_r     <= 1'b0;
      cal_calc_r <= 1'b0;
      sw_hit_r   <= 1'b0;
      sw_drop_r  <= 1'b0;
      send_upd_r <= 1'b0;
      nw_r       <= st_summed.count;
      if (ev_r.kind == EV_START) begin
        st_r             <= '0;
        st_r.gen         <= ev_r.gen;
        st_r.mode        <= ev_r.mode;
        st_r.profile     <= ev_r.profile;
        st_r.band        <= ev_r.band;
        st_r.slot        <= ev_r.slot;
        st_r.trk         <= (ev_r.mode == MODE_CAL) ? TRK_CAL : TRK_PULL_IN;
        st_r.coh         <= 4'd1;
        st_r.f_acc       <= {start_payload.doppler, 16'b0};
        st_r.c_acc       <= {start_payload.code_corr, 16'b0};
        st_r.doppler     <= start_payload.doppler;
        st_r.code_corr   <= start_payload.code_corr;
        st_r.pm          <= PM_INIT;
        st_r.fm          <= FM_INIT;
        st_r.prev_sample <= ev_r.sample;
        st_r.cal_epoch0  <= cal_epoch0;
      end else if (ev_r.kind == EV_DUMP && ev_ok) begin
        send_upd_r <= (st_r.mode == MODE_CLOSED);
        if (tracking) begin
          coasted_r <= coast_hit;
          st_r      <= st_summed;
          sw_hit_r  <= sw_hit_now;
          sw_drop_r <= sw_drop_now;
          close_r   <= close_now;
          calc_r    <= close_now && !st_summed.win_coasted;
        end else if (calibrating) begin
          st_r       <= cal_summed;
          cal_calc_r <= cal_close;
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
  a_event_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles_r <= 8'(EVENT_BUDGET));

  a_cev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cev_valid && !i_cev_ready |=> o_cev_valid && $stable(
      o_cev
  ));

  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ));

  // One update per closed-loop dump, leaving together with the dump
  a_upd_with_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r == SQ_WRITE |=> o_upd_valid == (o_cev.ev.kind == EV_DUMP && st_r.mode == MODE_CLOSED &&
                                             st_r.gen == o_cev.ev.gen));

  a_upd_only_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid |-> o_cev.ev.kind == EV_DUMP && o_upd.ch == o_cev.ev.ch &&
                      o_upd.apply_block == o_cev.ev.apply_block);

  a_units_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_r == SQ_WRITE |-> !cordic_out_valid && !mul_out_valid);

  a_one_cordic_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(filter_cordic_valid && cal_cordic_valid));

  a_one_mul_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {filter_mul_valid, cn0_mul_valid, cal_mul_valid}
  ));

  a_cal_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> st_r.mode != MODE_CAL);
`endif

endmodule
