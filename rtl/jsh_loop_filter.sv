// Loop filter steps of a closing window
//
// We run the discriminators, the carrier and code loop filters and the phase
// and frequency lock detectors of one window on the loop processor's step
// counter. The module issues its CORDIC and multiplier operations at fixed
// steps, keeps its intermediate values, and returns the loop state with its own
// fields updated. Nothing changes outside a window calculation.
module jsh_loop_filter
  import jsh_pkg::*;
  import jsh_loop_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_calc,
    input  logic        [ STEP_W-1:0] i_step,
    input  loop_state_t               i_state,
    // Only the prompt and the first-half prompt of the dump are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_acc_t                 i_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [        3:0] i_nw,
    input  coef_t                     i_coef         [NUM_PROFILES][NUM_COEFS],
    input  logic        [       31:0] i_plock,
    input  logic        [       31:0] i_flock,
    input  logic signed [       15:0] i_theta_p,
    input  logic signed [       15:0] i_theta_h,
    input  logic signed [       15:0] i_theta_s,
    input  logic        [  MAG_W-1:0] i_mag_e,
    input  logic        [  MAG_W-1:0] i_mag_l,
    input  logic signed [       17:0] i_ratio,
    input  logic                      i_mul_valid,
    input  logic        [   MT_W-1:0] i_mul_tag,
    input  logic signed [ACC48_W-1:0] i_mul_p,
    output logic                      o_cordic_valid,
    output logic                      o_cordic_linear,
    output logic signed [  MAG_W-1:0] o_cordic_x,
    output logic signed [  MAG_W-1:0] o_cordic_y,
    output logic        [   CT_W-1:0] o_cordic_tag,
    output logic                      o_mul_valid,
    output logic signed [       21:0] o_mul_a,
    output logic        [       15:0] o_mul_m,
    output logic        [        4:0] o_mul_shift,
    output logic        [   MT_W-1:0] o_mul_tag,
    output loop_state_t               o_state
);

  import jsh_loop_tables_pkg::FLL_NORM;

  logic [PROFILE_W-1:0] prof;
  logic pull_in;
  coef_t coef_fll_freq;
  coef_t coef_fll_rate;

  assign prof = i_state.profile;
  assign pull_in = (i_state.trk == TRK_PULL_IN);
  assign coef_fll_freq = pull_in ? i_coef[prof][C_PULL_FREQ] : i_coef[prof][C_ASSIST_FREQ];
  assign coef_fll_rate = pull_in ? i_coef[prof][C_PULL_RATE] : i_coef[prof][C_ASSIST_RATE];

  // Table entry by compare, because 11 entries do not fill the index
  logic [15:0] fll_norm;

  always_comb begin
    fll_norm = '0;
    for (int n = 0; n < $size(FLL_NORM); n++) begin
      if (4'(n) == i_nw) begin
        fll_norm = FLL_NORM[n];
      end
    end
  end

  // Working registers
  logic signed [15:0] phi_r;
  logic signed [19:0] nw_phi_r;
  logic signed [15:0] dtheta_r;
  logic signed [15:0] ef_r;
  logic signed [19:0] nw_ef_r;
  logic signed [17:0] r_r;
  logic signed [21:0] nw_r_r;
  logic signed [ACC48_W-1:0] t_prop_r;
  logic signed [ACC48_W-1:0] t_pfreq_r;
  logic signed [ACC48_W-1:0] t_prate_r;
  logic signed [ACC48_W-1:0] t_frate_r;
  logic signed [ACC48_W-1:0] t_ffreq_r;
  logic signed [ACC48_W-1:0] t_dfreq_r;
  logic signed [ACC48_W-1:0] t_dprop_r;
  logic signed [15:0] norm_r;
  logic [16:0] spread_r;
  logic spread_valid_r;
  logic signed [ACC48_W-1:0] acc_r;

  // Adder operands
  logic signed [ACC48_W-1:0] alu_a;
  logic signed [ACC48_W-1:0] alu_b;

  always_comb begin
    alu_a = acc_r;
    alu_b = '0;
    case (int'(i_step))
      T_A1: begin
        alu_a = i_state.r_acc;
        alu_b = t_prate_r;
      end
      T_A1 + 1: alu_b = t_frate_r;
      T_A1 + 2: begin
        alu_a = i_state.f_acc;
        alu_b = t_pfreq_r;
      end
      T_A1 + 3: alu_b = t_ffreq_r;
      T_A1 + 4: alu_b = i_nw[0] ? i_state.r_acc : '0;
      T_A1 + 5: alu_b = i_nw[1] ? i_state.r_acc <<< 1 : '0;
      T_A1 + 6: alu_b = i_nw[2] ? i_state.r_acc <<< 2 : '0;
      T_A1 + 7: alu_b = i_nw[3] ? i_state.r_acc <<< 3 : '0;
      T_A1 + 8: alu_b = t_prop_r;
      T_D1: begin
        alu_a = i_state.c_acc;
        alu_b = t_dfreq_r;
      end
      T_D1 + 1: alu_b = t_dprop_r;
      default:  ;
    endcase
  end

  // CORDIC issue
  always_comb begin
    o_cordic_valid  = 1'b0;
    o_cordic_linear = 1'b0;
    o_cordic_x      = '0;
    o_cordic_y      = '0;
    o_cordic_tag    = CT_P;
    if (i_calc) begin
      case (int'(i_step))
        0: begin
          o_cordic_valid = 1'b1;
          o_cordic_x     = MAG_W'(i_state.p_i);
          o_cordic_y     = MAG_W'(i_state.p_q);
          o_cordic_tag   = CT_P;
        end
        1: begin
          o_cordic_valid = 1'b1;
          o_cordic_x     = MAG_W'(i_state.e_i);
          o_cordic_y     = MAG_W'(i_state.e_q);
          o_cordic_tag   = CT_E;
        end
        2: begin
          o_cordic_valid = 1'b1;
          o_cordic_x     = MAG_W'(i_state.l_i);
          o_cordic_y     = MAG_W'(i_state.l_q);
          o_cordic_tag   = CT_L;
        end
        3: begin
          o_cordic_valid = 1'b1;
          o_cordic_x     = MAG_W'(i_state.n_i);
          o_cordic_y     = MAG_W'(i_state.n_q);
          o_cordic_tag   = CT_N;
        end
        4: begin
          o_cordic_valid = 1'b1;
          o_cordic_x     = MAG_W'(i_dump.h_i);
          o_cordic_y     = MAG_W'(i_dump.h_q);
          o_cordic_tag   = CT_H;
        end
        5: begin
          o_cordic_valid = 1'b1;
          o_cordic_x     = MAG_W'(i_dump.p_i) - MAG_W'(i_dump.h_i);
          o_cordic_y     = MAG_W'(i_dump.p_q) - MAG_W'(i_dump.h_q);
          o_cordic_tag   = CT_S;
        end
        T_LIN: begin
          o_cordic_valid  = 1'b1;
          o_cordic_linear = 1'b1;
          o_cordic_x      = $signed(i_mag_e + i_mag_l);
          o_cordic_y      = $signed(i_mag_e - i_mag_l);
          o_cordic_tag    = CT_LIN;
        end
        default: ;
      endcase
    end
  end

  // Multiplier issue
  always_comb begin
    o_mul_valid = 1'b0;
    o_mul_a     = '0;
    o_mul_m     = '0;
    o_mul_shift = 5'd8;
    o_mul_tag   = MT_PROP;
    if (i_calc) begin
      case (int'(i_step))
        T_M_PROP: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(phi_r);
          o_mul_m     = i_coef[prof][C_PLL_PROP][15:0];
          o_mul_shift = i_coef[prof][C_PLL_PROP][20:16];
          o_mul_tag   = MT_PROP;
        end
        T_M_PFREQ: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(nw_phi_r);
          o_mul_m     = i_coef[prof][C_PLL_FREQ][15:0];
          o_mul_shift = i_coef[prof][C_PLL_FREQ][20:16];
          o_mul_tag   = MT_PFREQ;
        end
        T_M_PRATE: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(nw_phi_r);
          o_mul_m     = i_coef[prof][C_PLL_RATE][15:0];
          o_mul_shift = i_coef[prof][C_PLL_RATE][20:16];
          o_mul_tag   = MT_PRATE;
        end
        T_M_NORM: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(dtheta_r);
          o_mul_m     = fll_norm;
          o_mul_shift = 5'd24;
          o_mul_tag   = MT_NORM;
        end
        T_M_FRATE: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(nw_ef_r);
          o_mul_m     = coef_fll_rate[15:0];
          o_mul_shift = coef_fll_rate[20:16];
          o_mul_tag   = MT_FRATE;
        end
        T_M_FFREQ: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(nw_ef_r);
          o_mul_m     = coef_fll_freq[15:0];
          o_mul_shift = coef_fll_freq[20:16];
          o_mul_tag   = MT_FFREQ;
        end
        T_M_DFREQ: begin
          o_mul_valid = 1'b1;
          o_mul_a     = nw_r_r;
          o_mul_m     = i_coef[prof][C_DLL_FREQ][15:0];
          o_mul_shift = i_coef[prof][C_DLL_FREQ][20:16];
          o_mul_tag   = MT_DFREQ;
        end
        T_M_DPROP: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(r_r);
          o_mul_m     = i_coef[prof][C_DLL_PROP][15:0];
          o_mul_shift = i_coef[prof][C_DLL_PROP][20:16];
          o_mul_tag   = MT_DPROP;
        end
        default: ;
      endcase
    end
  end

  // Multiplier results
  always_ff @(posedge i_clk) begin
    if (i_mul_valid) begin
      case (i_mul_tag)
        MT_PROP:  t_prop_r <= i_mul_p;
        MT_PFREQ: t_pfreq_r <= i_mul_p;
        MT_PRATE: t_prate_r <= i_mul_p;
        MT_NORM:  norm_r <= i_mul_p[15:0];
        MT_FRATE: t_frate_r <= i_mul_p;
        MT_FFREQ: t_ffreq_r <= i_mul_p;
        MT_DFREQ: t_dfreq_r <= i_mul_p;
        MT_DPROP: t_dprop_r <= i_mul_p;
        default:  ;
      endcase
    end
  end

  // Half-epoch discriminator, 0 for the first and partial epoch
  logic signed [15:0] half_ef;

  assign half_ef = (i_dump.h_i == '0 && i_dump.h_q == '0) ? 16'sd0 : 16'(i_theta_s - i_theta_h);

  // Angle magnitudes for the spread metrics, both 2^14 on average on noise
  logic [16:0] abs_half_ef;
  logic [16:0] abs_dtheta2;

  assign abs_half_ef = (half_ef < 0) ? 17'(-$signed({half_ef[15], half_ef})) : 17'(half_ef);
  assign abs_dtheta2 = (dtheta_r < 0) ? 17'(-$signed({dtheta_r, 1'b0})) : 17'({dtheta_r, 1'b0});

  // Discriminators and adder
  always_ff @(posedge i_clk) begin
    if (i_calc) begin
      acc_r <= alu_a + alu_b;

      if (int'(i_step) == T_PHI) begin
        phi_r    <= fold_half(i_theta_p);
        nw_phi_r <= 20'(fold_half(i_theta_p)) * $signed({1'b0, i_nw});
        dtheta_r <= fold_half(i_theta_p - i_state.theta_prev);
      end

      if (int'(i_step) == T_EF) begin
        if (i_state.synced) begin
          ef_r           <= i_state.prev_valid ? norm_r : 16'sd0;
          spread_r       <= abs_dtheta2;
          spread_valid_r <= i_state.prev_valid;
        end else begin
          ef_r           <= half_ef;
          spread_r       <= abs_half_ef;
          spread_valid_r <= (i_dump.h_i != '0 || i_dump.h_q != '0);
        end

        // The window-to-window form drives the filter once the frequency is locked
        if (i_state.synced || i_state.freq_lock) begin
          nw_ef_r <= i_state.prev_valid ? 20'(norm_r) * $signed({1'b0, i_nw}) : 20'sd0;
        end else begin
          nw_ef_r <= 20'(half_ef) * $signed({1'b0, i_nw});
        end
      end

      // Both magnitudes zero, tested apart, because the zero test of their sum was the
      // latest path of the filter
      if (int'(i_step) == T_R) begin
        if (i_mag_e == '0 && i_mag_l == '0) begin
          r_r    <= '0;
          nw_r_r <= '0;
        end else begin
          r_r    <= i_ratio;
          nw_r_r <= 22'(i_ratio) * $signed({1'b0, i_nw});
        end
      end
    end
  end

  // Lock metrics
  logic [15:0] abs_phi;
  logic signed [15:0] fm_scaled;
  logic [16:0] abs_fm;

  assign abs_phi = (phi_r < 0) ? 16'(-phi_r) : 16'(phi_r);
  assign fm_scaled = 16'(i_state.fm >>> 4);
  assign abs_fm = (fm_scaled < 0) ? 17'(-$signed({fm_scaled[15], fm_scaled})) : 17'(fm_scaled);

  // Loss count step, which never goes below zero
  logic signed [METRIC_W+1:0] loss_sum;
  logic [METRIC_W-1:0] loss_next;

  assign loss_sum = $signed({2'b0, i_state.loss}) + $signed({6'b0, abs_phi}) -
      $signed({6'b0, i_plock[31:16]});
  assign loss_next = (loss_sum < 0) ? '0 : METRIC_W'(loss_sum);

  // Spread levels, in 2^-16 cycle
  logic signal_short;
  logic signal_long;
  logic noise_short;
  logic noise_long;

  assign signal_short = i_state.spread_short[19:3] < 17'(SPREAD_SHORT_LOCK);
  assign signal_long  = i_state.spread_long[19:3] < 17'(SPREAD_LONG_LOCK);
  assign noise_short  = i_state.spread_short[19:3] > 17'(SPREAD_SHORT_UNLOCK);
  assign noise_long   = i_state.spread_long[19:3] > 17'(SPREAD_LONG_UNLOCK);

  // State updates
  always_comb begin
    o_state = i_state;
    if (i_calc) begin
      if (int'(i_step) == T_PHI + 1) begin
        o_state.pm = average_step(i_state.pm, {abs_phi, 4'b0}, PM_SHIFT);
        o_state.loss = i_state.phase_lock ? loss_next : '0;
      end

      if (int'(i_step) == T_EF + 1) begin
        o_state.fm = freq_metric_step(i_state.fm, METRIC_W'(ef_r) <<< 4, i_state.freq_lock);
        if (spread_valid_r) begin
          o_state.spread_short =
              average_step(i_state.spread_short, {spread_r, 3'b0}, SPREAD_SHORT_SHIFT);
          o_state.spread_long =
              average_step(i_state.spread_long, {spread_r, 3'b0}, SPREAD_LONG_SHIFT);
        end
        o_state.theta_prev = i_theta_p;
        o_state.prev_valid = 1'b1;
      end

      // Filter results
      if (int'(i_step) == T_A1 + 2) begin
        o_state.r_acc = acc_r;
      end
      if (int'(i_step) == T_A1 + 8) begin
        o_state.f_acc = acc_r;
      end
      if (int'(i_step) == T_A1 + 9) begin
        o_state.doppler = acc_r[47:16];
      end
      if (int'(i_step) == T_D1 + 1) begin
        o_state.c_acc = acc_r;
      end
      if (int'(i_step) == T_D1 + 2) begin
        o_state.code_corr = acc_r[47:16];
      end

      // Lock decisions and tracking state
      if (int'(i_step) == T_LOCK) begin
        if (!i_state.phase_lock) begin
          if (i_state.pm[19:4] < i_plock[15:0] && i_state.freq_lock) begin
            o_state.phase_lock = 1'b1;
          end
        end else if (i_state.loss[METRIC_W-1:LOSS_LIMIT_BITS] != '0) begin
          o_state.phase_lock = 1'b0;
          o_state.pm = PM_INIT;
          o_state.loss = '0;
        end
        if (abs_fm < 17'(i_flock[15:0]) && (signal_short || signal_long)) begin
          o_state.freq_lock = 1'b1;
        end else if (abs_fm > 17'(i_flock[31:16]) || (noise_short && noise_long)) begin
          o_state.freq_lock = 1'b0;
        end
      end

      if (int'(i_step) == T_END) begin
        if (i_state.trk == TRK_PULL_IN && i_state.phase_lock) begin
          o_state.trk = TRK_PLL;
        end else if (i_state.trk == TRK_PLL && !i_state.phase_lock) begin
          o_state.trk = TRK_PULL_IN;
        end
      end
    end
  end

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

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_calc |-> i_nw >= 4'd1 && i_nw <= 4'd10);
`endif

endmodule
