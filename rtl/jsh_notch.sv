// One adaptive complex notch section of the CW notch cascade
//
// The section runs y = x + a u with u = r yp - xp, one sample per four-cycle
// slot. The products of x and the squares of y are taken as two 18 x 9 halves
// that the next stage adds, while the coefficient products, which must close
// the recursion within the slot, have 16 x 18 multipliers of their own. The
// frequency step for the next sample is taken when a sample starts, from the
// gradient of the sample before it, so the new coefficient is ready for the
// slot's product stage. A detection window is judged three cycles after its
// last sample's slot, which is still ahead of the next sample's output. Next
// to a u we form a xp, the section's own prediction of the next input, which
// replaces the input of a sample that the pulse blanker flagged.
module jsh_notch
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sample start. Its data is read one and two cycles later.
    input logic        i_start,
    input logic        i_flag,
    input logic        i_bypass,
    input logic        i_clear,
    input logic        i_load,
    input notch_ctrl_t i_ctrl,
    input logic [31:0] i_freq,

    input logic signed [NOTCH_DATA_W-1:0] i_x_re,
    input logic signed [NOTCH_DATA_W-1:0] i_x_im,

    // Output, five cycles after the start
    output logic signed [NOTCH_DATA_W-1:0] o_re,
    output logic signed [NOTCH_DATA_W-1:0] o_im,
    output logic                           o_apply,

    output logic        [31:0] o_w,
    output logic               o_detect,
    output logic        [31:0] o_power_in,
    output logic        [31:0] o_power_out,
    output logic               o_irq
);

  localparam int DW = NOTCH_DATA_W;
  localparam int UW = NOTCH_DATA_W + 1;
  localparam int PW = 2 * DW;
  localparam int EW = 2 * DW - NOTCH_FRAC_W;
  localparam int SW = NOTCH_POWER_W;
  localparam int TW = NOTCH_POWER_W + 8;
  localparam int LW = DW + 10;
  localparam int HW = DW + 9;
  localparam int CW = NOTCH_COEF_W;
  localparam int AW = CW + DW;
  localparam int SPLIT = 26;
  localparam logic [15:0] ANGLE_SCALE = 16'd25736;
  localparam logic signed [DW-1:0] DATA_MAX = {1'b0, {(DW - 1) {1'b1}}};
  localparam logic signed [DW-1:0] DATA_MIN = {1'b1, {(DW - 1) {1'b0}}};

  function automatic logic signed [DW-1:0] saturate(input logic signed [DW:0] value);
    if (value > (DW + 1)'(DATA_MAX)) return DATA_MAX;
    if (value < (DW + 1)'(DATA_MIN)) return DATA_MIN;
    return value[DW-1:0];
  endfunction

  // Slot phases after the start: operands at 1, y at 2, output at 5, window
  // close at 7
  logic        [4:1] phase_r;
  logic        [5:1] run_r;
  logic        [5:1] flag_r;
  logic              count_c2;
  logic              count_c3;
  logic              clear_r;
  logic              load_r;
  logic              run_c0;
  logic              run_c1;
  logic              run_c2;
  logic              run_c3;

  // The reserved fields read 0 and are never used
  /* verilator lint_off UNUSEDSIGNAL */
  notch_ctrl_t       ctrl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  notch_ctrl_t       ctrl_next_r;
  notch_mode_e       mode_now;
  logic              run_now;
  logic              adapt_now;

  // Frequency and gradient
  logic        [31:0] w_r;
  logic        [31:0] step_r;
  // Only the low 32 bits of the shifted gradient step w, modulo 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PW:0] grad_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PW:0] grad;

  // Coefficient stages
  logic        [14:0] table_cos;
  logic        [14:0] table_sin;
  logic        [14:0] cos_t_r;
  logic        [14:0] sin_t_r;
  logic               cos_negative_t_r;
  logic               sin_negative_t_r;
  logic               cos_negative_d_r;
  logic               sin_negative_d_r;
  logic        [16:0] d24_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [31:0] d24_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0] cos_x_r;
  logic signed [15:0] sin_x_r;
  logic        [31:0] sin_d_r;
  logic        [31:0] cos_d_r;
  logic signed [33:0] sin_d_round;
  logic signed [33:0] cos_d_round;
  logic signed [15:0] a_re_next;
  logic signed [15:0] a_im_next;

  // Recursion
  logic signed [DW-1:0] p_re_r;
  logic signed [DW-1:0] p_im_r;
  logic signed [DW-1:0] p_re_next;
  logic signed [DW-1:0] p_im_next;
  logic signed [DW-1:0] x_re_r;
  logic signed [DW-1:0] x_im_r;
  logic signed [DW-1:0] x_re_now;
  logic signed [DW-1:0] x_im_now;
  logic signed [DW-1:0] y_re_r;
  logic signed [DW-1:0] y_im_r;
  logic signed [UW-1:0] u_re_next;
  logic signed [UW-1:0] u_im_next;
  logic signed [DW-1:0] out_re_r;
  logic signed [DW-1:0] out_im_r;
  logic                 apply_r;
  logic                 apply;

  // Products of x, in halves
  logic signed [DW-1:0] mul_a[4];
  logic signed [DW-1:0] mul_b[4];
  logic signed [LW-1:0] low_r[2];
  logic signed [HW-1:0] high_r[2];
  logic signed [LW:0] grad_low_r;
  logic signed [HW:0] grad_high_r;
  logic signed [PW+1:0] x_power;

  // Coefficient products
  logic signed [CW-1:0] coef_r[4];
  logic signed [DW-1:0] data_r[4];
  logic signed [AW-1:0] coef_prod_r[4];
  logic signed [PW+1:0] sum_re;
  logic signed [PW+1:0] sum_im;

  // Prediction a xp
  logic signed [CW-1:0] hat_coef_r[4];
  logic signed [DW-1:0] hat_data_r[4];
  logic signed [CW+9:0] hat_low_r[4];
  logic signed [CW+8:0] hat_high_r[4];
  logic signed [PW+1:0] hat_sum_re;
  logic signed [PW+1:0] hat_sum_im;
  logic signed [DW-1:0] hat_re_r;
  logic signed [DW-1:0] hat_im_r;

  // Squares of y, in halves
  logic signed [LW-1:0] y_low_re_r;
  logic signed [LW-1:0] y_low_im_r;
  logic signed [HW-1:0] y_high_re_r;
  logic signed [HW-1:0] y_high_im_r;
  logic signed [PW+1:0] y_power;

  // Detection
  logic        [EW-1:0] e_in_r;
  logic        [EW-1:0] e_out_r;
  logic        [SW-1:0] sum_in_r;
  logic        [SW-1:0] sum_out_r;
  logic        [TW-5:0] sum_low_r;
  logic        [TW-5:0] sum_high_r;
  logic        [  15:0] count_r;
  logic                 close_r;
  logic                 total_r;
  logic                 judge_r;
  logic        [   3:0] close_shift_r;
  logic        [SPLIT-1:0] scaled_low_r;
  logic        [TW-SPLIT-1:0] scaled_high_r;
  logic                 scaled_carry_r;
  logic        [TW-1:0] scaled_in;
  logic        [EW+3:0] e_scaled_low_r;
  logic        [EW+3:0] e_scaled_high_r;
  logic                 detect_r;
  logic                 detect_new;
  logic        [  31:0] power_in_r;
  logic        [  31:0] power_out_r;
  logic                 irq_r;

  // Slot control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      run_r   <= '0;
      flag_r  <= '0;
      clear_r <= 1'b0;
      load_r  <= 1'b0;
    end else begin
      phase_r <= {phase_r[3:1], i_start};
      run_r   <= {run_r[4:1], i_start && run_now};
      flag_r  <= {flag_r[4:1], i_start && i_flag};
      if (i_start) begin
        clear_r <= i_clear || i_load;
        load_r  <= i_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && i_load) begin
      ctrl_next_r <= i_ctrl;
    end
  end

  assign run_c0 = run_r[2];
  assign run_c1 = run_r[3];
  assign run_c2 = run_r[4];
  assign run_c3 = run_r[5];

  // A commit's settings count for its own sample from the start on
  assign mode_now = i_load ? i_ctrl.mode : ctrl_r.mode;
  assign run_now = !i_bypass && (mode_now != NOTCH_OFF);
  assign adapt_now = run_now && !i_clear && !i_load &&
                     (mode_now == NOTCH_ADAPTIVE || mode_now == NOTCH_AUTOMATIC);

  // Settings change at the data of the commit's sample, after the last use
  // of the old ones by the slot before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= NOTCH_CTRL_RESET;
    end else if (phase_r[2] && load_r) begin
      ctrl_r <= ctrl_next_r;
    end
  end

  // Frequency step

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_r <= '0;
    end else if (i_start && i_load) begin
      if (!i_ctrl.keep) begin
        w_r <= i_freq;
      end
    end else if (i_start && adapt_now) begin
      w_r <= w_r + step_r;
    end
  end

  // Coefficient from the frequency, three stages behind it. The table gives
  // magnitudes only, and the signs of the quadrant are applied one stage
  // later, because table and negation together missed the clock. The products
  // take the magnitudes, and the sign enters the rounding add as an inversion
  // with a carry in, which gives -P exactly.
  jsh_notch_rom u_rom (
      .i_index(w_r[30:22]),
      .o_cos  (table_cos),
      .o_sin  (table_sin)
  );

  assign d24_full = 32'(w_r[21:6]) * 32'(ANGLE_SCALE);

  always_ff @(posedge i_clk) begin
    cos_t_r <= table_cos;
    sin_t_r <= table_sin;
    cos_negative_t_r <= w_r[31] ^ w_r[30];
    sin_negative_t_r <= w_r[31];
    d24_r <= d24_full[30:14];
  end

  always_ff @(posedge i_clk) begin
    cos_x_r <= cos_negative_t_r ? -16'(cos_t_r) : 16'(cos_t_r);
    sin_x_r <= sin_negative_t_r ? -16'(sin_t_r) : 16'(sin_t_r);
    sin_d_r <= 32'(sin_t_r) * 32'(d24_r);
    cos_d_r <= 32'(cos_t_r) * 32'(d24_r);
    cos_negative_d_r <= cos_negative_t_r;
    sin_negative_d_r <= sin_negative_t_r;
  end

  assign sin_d_round = ({2'b00, sin_d_r} ^ {34{sin_negative_d_r}}) +
                       {10'd0, 1'b1, 22'd0, sin_negative_d_r};
  assign cos_d_round = ({2'b00, cos_d_r} ^ {34{cos_negative_d_r}}) +
                       {10'd0, 1'b1, 22'd0, cos_negative_d_r};

  assign a_re_next = cos_x_r - 16'(sin_d_round >>> 24);
  assign a_im_next = sin_x_r + 16'(cos_d_round >>> 24);

  // Phase 0: y = x + p, with the prediction as x for a flagged sample

  assign x_re_now = flag_r[2] ? hat_re_r : i_x_re;
  assign x_im_now = flag_r[2] ? hat_im_r : i_x_im;

  always_ff @(posedge i_clk) begin
    if (phase_r[2]) begin
      x_re_r <= x_re_now;
      x_im_r <= x_im_now;
      y_re_r <= saturate((DW + 1)'(x_re_now) + (DW + 1)'(p_re_r));
      y_im_r <= saturate((DW + 1)'(x_im_now) + (DW + 1)'(p_im_r));
    end
  end

  // Products of x and the next p, split at bit 9 of mul_b. The halves are
  // added in the stage that uses them. The operands hold until the next
  // sample, so the halves run free.
  always_ff @(posedge i_clk) begin
    if (run_r[1]) begin
      mul_a[0] <= i_x_re;
      mul_b[0] <= i_x_re;
      mul_a[1] <= i_x_im;
      mul_b[1] <= i_x_im;
      mul_a[2] <= i_x_re;
      mul_b[2] <= p_im_next;
      mul_a[3] <= i_x_im;
      mul_b[3] <= p_re_next;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      low_r[m]  <= LW'(mul_a[m]) * LW'($signed({1'b0, mul_b[m][8:0]}));
      high_r[m] <= HW'(mul_a[m]) * HW'($signed(mul_b[m][DW-1:9]));
    end
  end

  // Each gradient half is the difference of its two products, taken in the
  // product stage because the step register loads in the very next cycle
  always_ff @(posedge i_clk) begin
    grad_low_r <= (LW + 1)'(mul_a[2]) * (LW + 1)'($signed({1'b0, mul_b[2][8:0]})) -
                  (LW + 1)'(mul_a[3]) * (LW + 1)'($signed({1'b0, mul_b[3][8:0]}));
    grad_high_r <= (HW + 1)'(mul_a[2]) * (HW + 1)'($signed(mul_b[2][DW-1:9])) -
                   (HW + 1)'(mul_a[3]) * (HW + 1)'($signed(mul_b[3][DW-1:9]));
  end

  assign x_power = (((PW + 2)'(high_r[0]) + (PW + 2)'(high_r[1])) <<< 9) +
                   ((PW + 2)'(low_r[0]) + (PW + 2)'(low_r[1]));

  // Coefficient products, with a and u registered ahead of phase 2. The
  // operands of products 2 and 3 load every cycle, which gives the same values
  // at phase 2, because synthesis merged equal registers and the shared ones
  // then drove two multipliers and missed the clock.
  always_ff @(posedge i_clk) begin
    if (run_c1) begin
      coef_r[0] <= a_re_next;
      data_r[0] <= DW'(u_re_next);
      coef_r[1] <= a_im_next;
      data_r[1] <= DW'(u_im_next);
    end
  end

  always_ff @(posedge i_clk) begin
    coef_r[2] <= a_re_next;
    data_r[2] <= DW'(u_im_next);
    coef_r[3] <= a_im_next;
    data_r[3] <= DW'(u_re_next);
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 4; m++) begin
      coef_prod_r[m] <= AW'(coef_r[m]) * AW'(data_r[m]);
    end
  end

  // Products of the prediction, in halves like those of x, because whole
  // 16 x 18 products missed the clock here. Their operands load at phase 3 of
  // every sample, an enable that no other register shares, so that synthesis
  // keeps them apart from the operands of a u. Only a processed sample keeps
  // the result.
  always_ff @(posedge i_clk) begin
    if (phase_r[3]) begin
      hat_coef_r[0] <= a_re_next;
      hat_data_r[0] <= x_re_r;
      hat_coef_r[1] <= a_im_next;
      hat_data_r[1] <= x_im_r;
      hat_coef_r[2] <= a_re_next;
      hat_data_r[2] <= x_im_r;
      hat_coef_r[3] <= a_im_next;
      hat_data_r[3] <= x_re_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 4; m++) begin
      hat_low_r[m]  <= (CW + 10)'(hat_coef_r[m]) * (CW + 10)'($signed({1'b0, hat_data_r[m][8:0]}));
      hat_high_r[m] <= (CW + 9)'(hat_coef_r[m]) * (CW + 9)'($signed(hat_data_r[m][DW-1:9]));
    end
  end

  // Squares of y, in halves like those of x
  always_ff @(posedge i_clk) begin
    if (run_c1) begin
      y_low_re_r  <= LW'(y_re_r) * LW'($signed({1'b0, y_re_r[8:0]}));
      y_high_re_r <= HW'(y_re_r) * HW'($signed(y_re_r[DW-1:9]));
      y_low_im_r  <= LW'(y_im_r) * LW'($signed({1'b0, y_im_r[8:0]}));
      y_high_im_r <= HW'(y_im_r) * HW'($signed(y_im_r[DW-1:9]));
    end
  end

  assign y_power = (((PW + 2)'(y_high_re_r) + (PW + 2)'(y_high_im_r)) <<< 9) +
                   ((PW + 2)'(y_low_re_r) + (PW + 2)'(y_low_im_r));

  // Phase 2: output. The detector of a window that closed on the sample
  // before is in place by then.
  assign apply = run_c2 && ((ctrl_r.mode == NOTCH_FIXED) || (ctrl_r.mode == NOTCH_ADAPTIVE) ||
                            (ctrl_r.mode == NOTCH_AUTOMATIC && detect_r));

  always_ff @(posedge i_clk) begin
    if (phase_r[4]) begin
      out_re_r <= apply ? y_re_r : x_re_r;
      out_im_r <= apply ? y_im_r : x_im_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r <= 1'b0;
    end else if (phase_r[4]) begin
      apply_r <= apply;
    end
  end

  assign u_re_next = UW'(y_re_r) - UW'(y_re_r >>> ctrl_r.pole_shift) - UW'(x_re_r);
  assign u_im_next = UW'(y_im_r) - UW'(y_im_r >>> ctrl_r.pole_shift) - UW'(x_im_r);


  // Gradient. With y = x + p, Im(conj(y) p) equals Im(conj(x) p), so we take
  // the products from x at phase 0 and have the difference one cycle before
  // the next sample can start. The two agree exactly because y never
  // saturates, which the assertions below check. The stored gradient is zero
  // after a clear, also of a bypassed sample. The step is shifted with the M
  // of this sample, which is safe because a commit that changes M also clears
  // the section.
  assign grad = ((PW + 1)'(grad_high_r) <<< 9) + (PW + 1)'(grad_low_r);
  assign grad_step = grad >>> ctrl_r.step_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (phase_r[1] && clear_r) begin
      step_r <= '0;
    end else if (run_c1) begin
      step_r <= flag_r[3] ? '0 : grad_step[31:0];
    end
  end

  // Phase 3: p of the next sample. A clear zeroes p one cycle after its
  // start, which may be the cycle in which the slot before writes it, so
  // phase 0 needs no clear select in front of its adders and multipliers.
  assign sum_re = (PW + 2)'(coef_prod_r[0]) - (PW + 2)'(coef_prod_r[1]) + (PW + 2)'(8192);
  assign sum_im = (PW + 2)'(coef_prod_r[2]) + (PW + 2)'(coef_prod_r[3]) + (PW + 2)'(8192);

  always_comb begin
    p_re_next = p_re_r;
    p_im_next = p_im_r;
    if (phase_r[1] && clear_r) begin
      p_re_next = '0;
      p_im_next = '0;
    end else if (run_c3) begin
      p_re_next = DW'(sum_re >>> 14);
      p_im_next = DW'(sum_im >>> 14);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_re_r <= '0;
      p_im_r <= '0;
    end else begin
      p_re_r <= p_re_next;
      p_im_r <= p_im_next;
    end
  end

  // The prediction for the next sample, rounded as p and cleared with it
  assign hat_sum_re = (((PW + 2)'(hat_high_r[0]) - (PW + 2)'(hat_high_r[1])) <<< 9) +
                      ((PW + 2)'(hat_low_r[0]) - (PW + 2)'(hat_low_r[1])) + (PW + 2)'(8192);
  assign hat_sum_im = (((PW + 2)'(hat_high_r[2]) + (PW + 2)'(hat_high_r[3])) <<< 9) +
                      ((PW + 2)'(hat_low_r[2]) + (PW + 2)'(hat_low_r[3])) + (PW + 2)'(8192);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hat_re_r <= '0;
      hat_im_r <= '0;
    end else if (phase_r[1] && clear_r) begin
      hat_re_r <= '0;
      hat_im_r <= '0;
    end else if (run_c3) begin
      hat_re_r <= DW'(hat_sum_re >>> 14);
      hat_im_r <= DW'(hat_sum_im >>> 14);
    end
  end

  // Detection window, which a flagged sample leaves alone
  assign count_c2 = run_c2 && !flag_r[4];
  assign count_c3 = run_c3 && !flag_r[5];

  always_ff @(posedge i_clk) begin
    if (run_c1) begin
      e_in_r <= EW'(x_power >>> NOTCH_FRAC_W);
    end
    if (run_c2) begin
      e_out_r <= EW'(y_power >>> NOTCH_FRAC_W);
      e_scaled_low_r <= (EW + 4)'(e_in_r) * (EW + 4)'(ctrl_r.threshold[3:0]);
      e_scaled_high_r <= (EW + 4)'(e_in_r) * (EW + 4)'(ctrl_r.threshold[7:4]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_in_r <= '0;
      sum_out_r <= '0;
      sum_low_r <= '0;
      sum_high_r <= '0;
      count_r <= '0;
      close_r <= 1'b0;
      total_r <= 1'b0;
      judge_r <= 1'b0;
    end else begin
      close_r <= count_c2 && (count_r == 16'((1 << ctrl_r.window_log2) - 1));
      total_r <= close_r;
      judge_r <= total_r;
      if (count_c2) begin
        sum_in_r <= sum_in_r + SW'(e_in_r);
        count_r  <= count_r + 1'b1;
      end
      if (count_c3) begin
        sum_out_r <= sum_out_r + SW'(e_out_r);
        sum_low_r <= sum_low_r + (TW - 4)'(e_scaled_low_r);
        sum_high_r <= sum_high_r + (TW - 4)'(e_scaled_high_r);
      end
      // A clear of the next sample, at its phase 1, can meet the close of this
      // one at phase 5
      if (judge_r || (phase_r[3] && clear_r)) begin
        sum_in_r  <= '0;
        sum_out_r <= '0;
        sum_low_r <= '0;
        sum_high_r <= '0;
        count_r   <= '0;
      end
    end
  end

  // T x S_in is summed per sample in two halves of T, since T holds for a
  // whole window. The halves meet in two steps: the low bits and their carry
  // when the window is totalled, the carry into the high bits at the compare.
  always_ff @(posedge i_clk) begin
    if (close_r) begin
      close_shift_r <= ctrl_r.window_log2;
    end
    if (total_r) begin
      {scaled_carry_r, scaled_low_r} <= (SPLIT + 1)'(sum_low_r[SPLIT-1:0]) +
                                        (SPLIT + 1)'({sum_high_r[SPLIT-5:0], 4'd0});
      scaled_high_r <= (TW - SPLIT)'(sum_low_r[TW-5:SPLIT]) + sum_high_r[TW-5:SPLIT-4];
    end
  end

  assign scaled_in = {scaled_high_r + (TW - SPLIT)'(scaled_carry_r), scaled_low_r};
  assign detect_new = ({sum_out_r, 8'd0} < scaled_in);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_r <= 1'b0;
      power_in_r <= '0;
      power_out_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_r <= judge_r && detect_new && !detect_r;
      if (judge_r) begin
        detect_r <= detect_new;
        power_in_r <= 32'(sum_in_r >> close_shift_r);
        power_out_r <= 32'(sum_out_r >> close_shift_r);
      end
      if (phase_r[3] && load_r) begin
        detect_r <= 1'b0;
      end
    end
  end

  assign o_re = out_re_r;
  assign o_im = out_im_r;
  assign o_apply = apply_r;
  assign o_w = w_r;
  assign o_detect = detect_r;
  assign o_power_in = power_in_r;
  assign o_power_out = power_out_r;
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  // One sample per slot
  assert property (@(posedge i_clk) disable iff (!reset_done) i_start |-> (phase_r[3:1] == '0));

  // A bypassed or idle sample changes no frequency
  assert property (@(posedge i_clk) disable iff (!past_valid)
    i_start && !i_load && !run_now |=> $stable(w_r));

  // The window closes only on a processed sample that was not flagged
  assert property (@(posedge i_clk) disable iff (!past_valid) close_r |-> $past(count_c2));

  // A flagged sample adds nothing to the window and leaves a zero gradient
  assert property (@(posedge i_clk) disable iff (!past_valid)
    run_c2 && flag_r[4] && !judge_r && !(phase_r[3] && clear_r) |=> $stable(sum_in_r) && $stable(count_r));
  assert property (@(posedge i_clk) disable iff (!past_valid)
    run_c1 && flag_r[3] && !(phase_r[1] && clear_r) |=> step_r == '0);

  // The prediction stays within 18 bits
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c3 |-> ((hat_sum_re >>> 14) == (PW + 2)'(DW'(hat_sum_re >>> 14))) &&
               ((hat_sum_im >>> 14) == (PW + 2)'(DW'(hat_sum_im >>> 14))));

  // y never saturates, u and p stay within 18 bits for every input the
  // cascade can give
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c0 |-> (saturate((DW + 1)'(x_re_now) + (DW + 1)'(p_re_r)) ==
                DW'((DW + 1)'(x_re_now) + (DW + 1)'(p_re_r))) &&
               (saturate((DW + 1)'(x_im_now) + (DW + 1)'(p_im_r)) ==
                DW'((DW + 1)'(x_im_now) + (DW + 1)'(p_im_r))));
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c1 |-> (u_re_next == UW'(DW'(u_re_next))) && (u_im_next == UW'(DW'(u_im_next))));
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c3 |-> ((sum_re >>> 14) == (PW + 2)'(DW'(sum_re >>> 14))) &&
               ((sum_im >>> 14) == (PW + 2)'(DW'(sum_im >>> 14))));

  // The halves add up to the whole products
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c1 |-> (x_power == (PW + 2)'(mul_a[0]) * (PW + 2)'(mul_b[0]) +
                           (PW + 2)'(mul_a[1]) * (PW + 2)'(mul_b[1])) &&
               (grad == (PW + 1)'(mul_a[2]) * (PW + 1)'(mul_b[2]) -
                        (PW + 1)'(mul_a[3]) * (PW + 1)'(mul_b[3])));
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c2 |-> (y_power == (PW + 2)'(y_re_r) * (PW + 2)'(y_re_r) +
                           (PW + 2)'(y_im_r) * (PW + 2)'(y_im_r)));

  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c3 |-> (hat_sum_re == (PW + 2)'(hat_coef_r[0]) * (PW + 2)'(hat_data_r[0]) -
                              (PW + 2)'(hat_coef_r[1]) * (PW + 2)'(hat_data_r[1]) +
                              (PW + 2)'(8192)) &&
               (hat_sum_im == (PW + 2)'(hat_coef_r[2]) * (PW + 2)'(hat_data_r[2]) +
                              (PW + 2)'(hat_coef_r[3]) * (PW + 2)'(hat_data_r[3]) +
                              (PW + 2)'(8192)));

  // The free-running operands agree with the loaded ones when they are used
  assert property (@(posedge i_clk) disable iff (!reset_done)
    run_c2 |-> (coef_r[2] == coef_r[0]) && (coef_r[3] == coef_r[1]) &&
               (data_r[2] == data_r[1]) && (data_r[3] == data_r[0]));

  // The compare sees T x S_in in full
  assert property (@(posedge i_clk) disable iff (!past_valid)
    judge_r |-> (scaled_in == $past(TW'(sum_low_r) + {sum_high_r, 4'd0})));
`endif

endmodule
