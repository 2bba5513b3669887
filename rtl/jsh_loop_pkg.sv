// Loop processor internal types, step schedule and fixed-point helpers
package jsh_loop_pkg;
  import jsh_pkg::*;
  import jsh_loop_tables_pkg::LOG2_FRAC;

  // Not every module of the loop processor reads every constant
  /* verilator lint_off UNUSEDPARAM */

  localparam int SUM_W = 32;
  localparam int ACC48_W = 48;
  localparam int MAG_W = 36;
  localparam int POWER_W = 40;
  localparam int METRIC_W = 20;
  localparam int COEF_W = 21;
  localparam int NUM_COEFS = 9;
  localparam int EVENT_BUDGET = 128;
  localparam int STEP_W = 7;
  localparam int CN0_PERIOD_MS = 50;
  localparam int PERIOD_MS_W = 6;

  typedef logic [COEF_W-1:0] coef_t;

  // Coefficients of a profile
  localparam int C_PLL_PROP = 0;
  localparam int C_PLL_FREQ = 1;
  localparam int C_PLL_RATE = 2;
  localparam int C_PULL_FREQ = 3;
  localparam int C_PULL_RATE = 4;
  localparam int C_ASSIST_FREQ = 5;
  localparam int C_ASSIST_RATE = 6;
  localparam int C_DLL_PROP = 7;
  localparam int C_DLL_FREQ = 8;

  localparam logic [METRIC_W-1:0] PM_INIT = METRIC_W'(1 << 17);
  localparam logic [METRIC_W-1:0] FM_INIT = METRIC_W'((1 << 19) - 1);

  // A 16-window phase metric could not tell a 30 dB-Hz lock at 1 ms from noise
  localparam int PM_SHIFT = 6;

  // Phase lock clears when the loss count reaches 2^17
  localparam int LOSS_LIMIT_BITS = 17;

  localparam int FM_SHIFT_UNLOCKED = 4;
  localparam int FM_SHIFT_LOCKED = 8;

  // Frequency lock also needs the mean angle of the frequency discriminator below its
  // level on noise, 2^14 whatever the signal level, in a short or a long average. The
  // averaged signed reading alone goes to zero on noise, and it set frequency lock within
  // 100 ms at 30 dB-Hz. The short average passes from about 35 dB-Hz, the long one
  // at 30 dB-Hz.
  localparam logic [METRIC_W-1:0] SPREAD_INIT = METRIC_W'(1 << 17);
  localparam int SPREAD_SHORT_SHIFT = 5;
  localparam int SPREAD_LONG_SHIFT = 8;
  localparam logic [15:0] SPREAD_SHORT_LOCK = 16'd9728;
  localparam logic [15:0] SPREAD_SHORT_UNLOCK = 16'd12288;
  localparam logic [15:0] SPREAD_LONG_LOCK = 16'd14336;
  localparam logic [15:0] SPREAD_LONG_UNLOCK = 16'd15360;

  // CORDIC tags
  localparam int CT_W = 3;
  localparam logic [CT_W-1:0] CT_P = 3'd0;
  localparam logic [CT_W-1:0] CT_E = 3'd1;
  localparam logic [CT_W-1:0] CT_L = 3'd2;
  localparam logic [CT_W-1:0] CT_N = 3'd3;
  localparam logic [CT_W-1:0] CT_H = 3'd4;
  localparam logic [CT_W-1:0] CT_S = 3'd5;
  localparam logic [CT_W-1:0] CT_LIN = 3'd6;

  // Multiplier tags
  localparam int MT_W = 5;
  localparam logic [MT_W-1:0] MT_PROP = 5'd0;
  localparam logic [MT_W-1:0] MT_PFREQ = 5'd1;
  localparam logic [MT_W-1:0] MT_PRATE = 5'd2;
  localparam logic [MT_W-1:0] MT_NORM = 5'd3;
  localparam logic [MT_W-1:0] MT_SQP = 5'd4;
  localparam logic [MT_W-1:0] MT_SQN = 5'd5;
  localparam logic [MT_W-1:0] MT_FRATE = 5'd6;
  localparam logic [MT_W-1:0] MT_FFREQ = 5'd7;
  localparam logic [MT_W-1:0] MT_CN0 = 5'd8;
  localparam logic [MT_W-1:0] MT_DFREQ = 5'd9;
  localparam logic [MT_W-1:0] MT_DPROP = 5'd10;
  localparam logic [MT_W-1:0] MT_C1_LO = 5'd11;
  localparam logic [MT_W-1:0] MT_C1_HI = 5'd12;
  localparam logic [MT_W-1:0] MT_R2 = 5'd13;
  localparam logic [MT_W-1:0] MT_R3 = 5'd14;
  localparam logic [MT_W-1:0] MT_C3_LO = 5'd15;
  localparam logic [MT_W-1:0] MT_C3_HI = 5'd16;

  // Window schedule, in steps after the first CORDIC issue. A result is usable
  // one cycle after its unit's latency.
  localparam int CORDIC_USE = 36;
  localparam int MUL_USE = 5;
  localparam int T_PHI = CORDIC_USE;
  localparam int T_M_PROP = T_PHI + 1;
  localparam int T_M_PFREQ = T_PHI + 2;
  localparam int T_M_PRATE = T_PHI + 3;
  localparam int T_M_NORM = T_PHI + 4;
  localparam int T_LIN = 2 + CORDIC_USE;
  localparam int T_SH = 3 + CORDIC_USE;
  localparam int T_MPN = T_SH + 1;
  localparam int T_M_SQP = T_MPN + 1;
  localparam int T_M_SQN = T_MPN + 2;
  localparam int T_EF = T_M_NORM + MUL_USE;
  localparam int T_M_FRATE = T_EF + 1;
  localparam int T_M_FFREQ = T_EF + 2;
  localparam int T_PWR = T_M_SQN + MUL_USE;
  localparam int T_X = T_PWR + 1;
  localparam int T_LOG1 = T_X + 1;
  localparam int T_LOG2 = T_LOG1 + 1;
  localparam int T_LDIFF = T_LOG2 + 1;
  localparam int T_M_CN0 = T_LDIFF + 1;
  localparam int T_CN0 = T_M_CN0 + MUL_USE;
  localparam int T_CNF = T_CN0 + 1;
  localparam int T_R = T_LIN + CORDIC_USE;
  localparam int T_M_DFREQ = T_R + 1;
  localparam int T_M_DPROP = T_R + 2;
  localparam int T_A1 = T_M_FFREQ + MUL_USE;
  localparam int T_A10 = T_A1 + 9;
  localparam int T_D1 = (T_A10 + 1 > T_M_DPROP + MUL_USE) ? T_A10 + 1 : T_M_DPROP + MUL_USE;
  localparam int T_D3 = T_D1 + 2;
  localparam int T_LOCK = (T_D3 > T_CNF + 1) ? T_D3 + 1 : T_CNF + 2;
  localparam int T_END = T_LOCK + 1;

  // Calibration solve schedule
  localparam int T_CAL_SUM = 2 + CORDIC_USE;
  localparam int T_CAL_CLAMP = T_CAL_SUM + 1;
  localparam int T_CAL_LIN = T_CAL_CLAMP + 1;
  localparam int T_CAL_R = T_CAL_LIN + CORDIC_USE;
  localparam int T_CAL_M_C1_LO = T_CAL_R + 1;
  localparam int T_CAL_M_C1_HI = T_CAL_R + 2;
  localparam int T_CAL_M_R2 = T_CAL_R + 3;
  localparam int T_CAL_M_R3 = T_CAL_M_R2 + MUL_USE;
  localparam int T_CAL_R3 = T_CAL_M_R3 + MUL_USE;
  localparam int T_CAL_M_C3_LO = T_CAL_R3 + 1;
  localparam int T_CAL_M_C3_HI = T_CAL_R3 + 2;
  localparam int T_CAL_END = T_CAL_M_C3_HI + MUL_USE + 1;

  // Per-channel loop state
  typedef struct packed {
    gen_t gen;
    ch_mode_e mode;
    logic [PROFILE_W-1:0] profile;
    logic [BAND_W-1:0] band;
    slot_idx_t slot;
    trk_state_e trk;
    logic phase_lock;
    logic freq_lock;
    logic code_lock;
    logic synced;
    logic [3:0] coh;
    logic [3:0] count;
    logic win_coasted;
    logic last_blanked;
    logic prev_valid;
    logic signed [15:0] theta_prev;
    logic signed [SUM_W-1:0] e_i;
    logic signed [SUM_W-1:0] e_q;
    logic signed [SUM_W-1:0] p_i;
    logic signed [SUM_W-1:0] p_q;
    logic signed [SUM_W-1:0] l_i;
    logic signed [SUM_W-1:0] l_q;
    logic signed [SUM_W-1:0] n_i;
    logic signed [SUM_W-1:0] n_q;
    logic signed [ACC48_W-1:0] f_acc;
    logic signed [ACC48_W-1:0] r_acc;
    logic signed [ACC48_W-1:0] c_acc;
    logic [FREQ_W-1:0] doppler;
    logic [FREQ_W-1:0] code_corr;
    logic [METRIC_W-1:0] pm;
    logic [METRIC_W-1:0] loss;
    logic signed [METRIC_W-1:0] fm;
    logic [METRIC_W-1:0] spread_short;
    logic [METRIC_W-1:0] spread_long;
    logic [CN0_W-1:0] cn0;
    logic cn0_valid;
    logic [3:0] per_nw;
    logic [PERIOD_MS_W-1:0] per_ms;
    logic [4:0] per_sh;
    logic [POWER_W-1:0] ps;
    logic [POWER_W-1:0] ns;
    logic [15:0] lost_ms;
    sidx_t prev_sample;
    logic [3:0] cal_epoch0;
    logic cal_open;
    logic cal_done;
  } loop_state_t;

  // Angle folded into [-2^14, 2^14)
  function automatic logic signed [15:0] fold_half(input logic signed [15:0] angle);
    if (angle >= 16'sd16384 || angle < -16'sd16384) begin
      return angle + 16'sh8000;
    end
    return angle;
  endfunction

  function automatic logic [5:0] bit_length(input logic [POWER_W-1:0] value);
    logic [5:0] length;
    length = '0;
    for (int k = 0; k < POWER_W; k++) begin
      if (value[k]) begin
        length = 6'(k + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [15:0] sat16(input logic [MAG_W-1:0] value);
    return (value > MAG_W'(16'hFFFF)) ? 16'hFFFF : value[15:0];
  endfunction

  // Low-pass step of an unsigned metric
  function automatic logic [METRIC_W-1:0] average_step(
      input logic [METRIC_W-1:0] metric, input logic [METRIC_W-1:0] target, input int shift);
    logic signed [METRIC_W:0] delta;
    delta = $signed({1'b0, target}) - $signed({1'b0, metric});
    return metric + METRIC_W'(delta >>> shift);
  endfunction

  // Signed, because the frequency metric and its target change sign
  function automatic logic signed [METRIC_W-1:0] freq_metric_step(
      input logic signed [METRIC_W-1:0] metric, input logic signed [METRIC_W-1:0] target,
      input logic locked);
    logic signed [METRIC_W:0] delta;
    delta = (METRIC_W + 1)'(target) - (METRIC_W + 1)'(metric);
    if (locked) begin
      return metric + METRIC_W'(delta >>> FM_SHIFT_LOCKED);
    end
    return metric + METRIC_W'(delta >>> FM_SHIFT_UNLOCKED);
  endfunction

  // log2 by leading one and table
  function automatic logic [15:0] log2q(input logic [POWER_W-1:0] value, input logic [5:0] length);
    logic [5:0] k;
    logic [5:0] frac;
    k = length - 6'd1;
    frac = 6'(({value, 6'b0}) >> k);
    return {2'b0, k, 8'b0} + 16'(LOG2_FRAC[frac]);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
