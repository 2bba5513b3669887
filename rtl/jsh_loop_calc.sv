// Loop window calculation
//
// When a window closes, the sequencer steps through a fixed schedule and this
// block does the work of each step: the loop filter and the C/N0 estimate for a
// tracking channel, or the calibration solve. The three share one CORDIC and
// one multiplier.
module jsh_loop_calc
  import jsh_pkg::*;
  import jsh_loop_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_calc,
    input  logic                        i_cal,
    input  logic        [   STEP_W-1:0] i_step,
    input  loop_state_t                 i_state,
    input  corr_acc_t                   i_dump,
    input  logic        [  EPOCH_W-1:0] i_epoch,
    input  ch_t                         i_ch,
    input  logic        [          3:0] i_nw,
    input  coef_t                       i_coef      [NUM_PROFILES][NUM_COEFS],
    input  logic        [         31:0] i_plock,
    input  logic        [         31:0] i_flock,
    input  logic        [         31:0] i_cn0_lost,
    input  logic        [         15:0] i_lost_ms,
    input  logic        [NUM_BANDS-1:0] i_first_odd,
    input  cal_coef_t                   i_c1        [   NUM_BANDS][NUM_SLOTS],
    input  cal_coef_t                   i_c3        [   NUM_BANDS][NUM_SLOTS],
    output loop_state_t                 o_cal_summed,
    output logic                        o_cal_close,
    output loop_state_t                 o_state,
    output logic                        o_busy,
    output logic                        o_cal_valid,
    output cal_result_t                 o_cal_result
);

  // Shared unit results
  logic cordic_out_valid;
  logic mul_out_valid;
  logic [MT_W-1:0] mul_out_tag;
  logic signed [ACC48_W-1:0] mul_p;
  logic signed [15:0] theta_p_r;
  logic signed [15:0] theta_h_r;
  logic signed [15:0] theta_s_r;
  logic [MAG_W-1:0] mag_p_r;
  logic [MAG_W-1:0] mag_e_r;
  logic [MAG_W-1:0] mag_l_r;
  logic [MAG_W-1:0] mag_n_r;
  logic signed [17:0] ratio_r;

  // Calibration sums and solve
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
      .i_state        (i_state),
      .i_dump         (i_dump),
      .i_epoch        (i_epoch),
      .i_ch           (i_ch),
      .i_first_odd    (i_first_odd),
      .i_c1           (i_c1),
      .i_c3           (i_c3),
      .i_calc         (i_calc && i_cal),
      .i_step         (i_step),
      .i_theta_p      (theta_p_r),
      .i_mag_e        (mag_e_r),
      .i_mag_l        (mag_l_r),
      .i_ratio        (ratio_r),
      .i_mul_valid    (mul_out_valid),
      .i_mul_tag      (mul_out_tag),
      .i_mul_p        (mul_p),
      .o_summed       (o_cal_summed),
      .o_close        (o_cal_close),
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

  assign track_calc = i_calc && !i_cal;

  jsh_loop_filter u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_calc         (track_calc),
      .i_step         (i_step),
      .i_state        (i_state),
      .i_dump         (i_dump),
      .i_nw           (i_nw),
      .i_coef         (i_coef),
      .i_plock        (i_plock),
      .i_flock        (i_flock),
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
      .i_step     (i_step),
      .i_state    (filter_state),
      .i_nw       (i_nw),
      .i_cn0_lost (i_cn0_lost),
      .i_lost_ms  (i_lost_ms),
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
      .o_state    (o_state)
  );

  // Shared CORDIC and multiplier
  jsh_loop_units u_units (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_filter_cordic_valid (filter_cordic_valid),
      .i_filter_cordic_linear(filter_cordic_linear),
      .i_filter_cordic_x     (filter_cordic_x),
      .i_filter_cordic_y     (filter_cordic_y),
      .i_filter_cordic_tag   (filter_cordic_tag),
      .i_cal_cordic_valid    (cal_cordic_valid),
      .i_cal_cordic_linear   (cal_cordic_linear),
      .i_cal_cordic_x        (cal_cordic_x),
      .i_cal_cordic_y        (cal_cordic_y),
      .i_cal_cordic_tag      (cal_cordic_tag),
      .i_filter_mul_valid    (filter_mul_valid),
      .i_filter_mul_a        (filter_mul_a),
      .i_filter_mul_m        (filter_mul_m),
      .i_filter_mul_shift    (filter_mul_shift),
      .i_filter_mul_tag      (filter_mul_tag),
      .i_cn0_mul_valid       (cn0_mul_valid),
      .i_cn0_mul_a           (cn0_mul_a),
      .i_cn0_mul_m           (cn0_mul_m),
      .i_cn0_mul_shift       (cn0_mul_shift),
      .i_cn0_mul_tag         (cn0_mul_tag),
      .i_cal_mul_valid       (cal_mul_valid),
      .i_cal_mul_a           (cal_mul_a),
      .i_cal_mul_m           (cal_mul_m),
      .i_cal_mul_shift       (cal_mul_shift),
      .i_cal_mul_tag         (cal_mul_tag),
      .o_cordic_valid        (cordic_out_valid),
      .o_theta_p             (theta_p_r),
      .o_theta_h             (theta_h_r),
      .o_theta_s             (theta_s_r),
      .o_mag_p               (mag_p_r),
      .o_mag_e               (mag_e_r),
      .o_mag_l               (mag_l_r),
      .o_mag_n               (mag_n_r),
      .o_ratio               (ratio_r),
      .o_mul_valid           (mul_out_valid),
      .o_mul_tag             (mul_out_tag),
      .o_mul_p               (mul_p)
  );

  // Results still in flight
  assign o_busy = cordic_out_valid || mul_out_valid;

endmodule
