// Calibration sums and solve of the loop processor
//
// A calibration channel sums E, P and L over its first EW whole epochs, the
// window of its batch, where the carrier offsets of the test signal cancel the
// other slots. At the window end the loop processor steps through the solve:
// the CORDIC gives the prompt angle and the E and L magnitudes, its linear mode
// the ratio r = (E - L) / (E + L), and four passes of the shared multiplier
// evaluate tau = c1 r + c3 r^3 for the curve of the channel's band and slot.
module jsh_loop_cal
  import jsh_pkg::*;
  import jsh_loop_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  loop_state_t                 i_state,
    // The noise arm and the first-half prompt take no part in calibration
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_acc_t                   i_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  EPOCH_W-1:0] i_epoch,
    input  ch_t                         i_ch,
    // The test signal has no signs, so the slot parity takes no part either
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [NUM_BANDS-1:0] i_first_odd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cal_coef_t                   i_c1           [NUM_BANDS][NUM_SLOTS],
    input  cal_coef_t                   i_c3           [NUM_BANDS][NUM_SLOTS],
    input  logic                        i_calc,
    input  logic        [   STEP_W-1:0] i_step,
    input  logic signed [         15:0] i_theta_p,
    input  logic        [    MAG_W-1:0] i_mag_e,
    input  logic        [    MAG_W-1:0] i_mag_l,
    input  logic signed [         17:0] i_ratio,
    input  logic                        i_mul_valid,
    input  logic        [     MT_W-1:0] i_mul_tag,
    input  logic signed [  ACC48_W-1:0] i_mul_p,
    output loop_state_t                 o_summed,
    output logic                        o_close,
    output logic                        o_cordic_valid,
    output logic                        o_cordic_linear,
    output logic signed [    MAG_W-1:0] o_cordic_x,
    output logic signed [    MAG_W-1:0] o_cordic_y,
    output logic        [     CT_W-1:0] o_cordic_tag,
    output logic                        o_mul_valid,
    output logic signed [         21:0] o_mul_a,
    output logic        [         15:0] o_mul_m,
    output logic        [          4:0] o_mul_shift,
    output logic        [     MT_W-1:0] o_mul_tag,
    output logic                        o_cal_valid,
    output cal_result_t                 o_cal_result
);

  localparam int SOLVE_W = 64;
  localparam int TAU_SHIFT = 30;
  localparam int TAU_W = SOLVE_W - TAU_SHIFT;
  localparam logic signed [SOLVE_W-1:0] TAU_ROUND = SOLVE_W'(1) <<< (TAU_SHIFT - 1);
  localparam logic signed [TAU_W-1:0] TAU_MAX = TAU_W'(32767);
  localparam logic signed [TAU_W-1:0] TAU_MIN = -TAU_W'(32768);

  // Inputs of the channel's band, selected by compare so that the one-band
  // build never indexes past its arrays
  cal_coef_t c1_select;
  cal_coef_t c3_select;

  always_comb begin
    c1_select = i_c1[0][0];
    c3_select = i_c3[0][0];
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (BAND_W'(b) == i_state.band) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (SLOT_IDX_W'(slot) == i_state.slot) begin
            c1_select = i_c1[b][slot];
            c3_select = i_c3[b][slot];
          end
        end
      end
    end
  end

  // Curve of the slot, taken at the first solve step so that the wide select
  // stays off the multiplier path
  cal_coef_t c1_r;
  cal_coef_t c3_r;

  always_ff @(posedge i_clk) begin
    if (i_calc && i_step == '0) begin
      c1_r <= c1_select;
      c3_r <= c3_select;
    end
  end

  // Window of the dump. The first dump (k = 1) closes the part of an epoch
  // before the window, which takes dumps 2 to EW + 1 with EW = 10 (w + 1).
  logic [EPOCH_W-1:0] window_last;
  logic first;
  logic take;

  assign window_last = EPOCH_W'({i_state.cal_epoch0, 3'b0}) + EPOCH_W'({i_state.cal_epoch0, 1'b0}) +
      EPOCH_W'(11);
  assign first = !i_state.cal_open && !i_state.cal_done && i_epoch == EPOCH_W'(2);
  assign take = first || i_state.cal_open;
  assign o_close = take && i_epoch == window_last;

  always_comb begin
    o_summed = i_state;
    if (take) begin
      o_summed.e_i = i_state.e_i + SUM_W'($signed(i_dump.e_i));
      o_summed.e_q = i_state.e_q + SUM_W'($signed(i_dump.e_q));
      o_summed.p_i = i_state.p_i + SUM_W'($signed(i_dump.p_i));
      o_summed.p_q = i_state.p_q + SUM_W'($signed(i_dump.p_q));
      o_summed.l_i = i_state.l_i + SUM_W'($signed(i_dump.l_i));
      o_summed.l_q = i_state.l_q + SUM_W'($signed(i_dump.l_q));
      o_summed.cal_open = !o_close;
      o_summed.cal_done = o_close;
    end
  end

  // Curve magnitudes
  logic c1_negative;
  logic c3_negative;
  logic [31:0] c1_mag;
  logic [31:0] c3_mag;

  assign c1_negative = c1_r[CAL_COEF_W-1];
  assign c3_negative = c3_r[CAL_COEF_W-1];
  assign c1_mag = c1_negative ? 32'(-c1_r) : 32'(c1_r);
  assign c3_mag = c3_negative ? 32'(-c3_r) : 32'(c3_r);

  // Solve registers
  logic [MAG_W:0] sum_r;
  logic signed [MAG_W+4:0] diff16_r;
  logic signed [MAG_W-1:0] clamp_r;
  logic signed [15:0] carrier_r;
  logic signed [17:0] r_r;
  logic [12:0] r_mag_r;
  logic r_negative_r;
  logic [15:0] r2_r;
  logic [28:0] r3_prod_r;
  logic signed [21:0] r3_r;
  logic signed [SOLVE_W-1:0] acc_r;
  logic signed [SOLVE_W-1:0] term_r;
  logic term_valid_r;
  logic term_first_r;
  logic valid_r;
  cal_result_t result_r;

  logic signed [MAG_W+4:0] bound;
  logic [17:0] ratio_mag;
  logic signed [TAU_W-1:0] tau;

  assign bound = $signed({3'b0, sum_r, 1'b0});
  assign ratio_mag = (i_ratio < 0) ? 18'(-i_ratio) : 18'(i_ratio);
  assign tau = TAU_W'(acc_r >>> TAU_SHIFT);

  // Signed product term of a curve coefficient
  function automatic logic signed [SOLVE_W-1:0] term(input logic signed [ACC48_W-1:0] product,
                                                     input int shift, input logic flip);
    logic signed [SOLVE_W-1:0] value;
    value = SOLVE_W'(product) <<< shift;
    return (value ^ {SOLVE_W{flip}}) + SOLVE_W'(flip);
  endfunction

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
        T_CAL_LIN: begin
          o_cordic_valid  = 1'b1;
          o_cordic_linear = 1'b1;
          o_cordic_x      = $signed(MAG_W'(sum_r));
          o_cordic_y      = clamp_r;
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
    o_mul_tag   = MT_C1_LO;
    if (i_calc) begin
      case (int'(i_step))
        T_CAL_M_C1_LO: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(r_r);
          o_mul_m     = c1_mag[15:0];
          o_mul_tag   = MT_C1_LO;
        end
        T_CAL_M_C1_HI: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(r_r);
          o_mul_m     = c1_mag[31:16];
          o_mul_tag   = MT_C1_HI;
        end
        T_CAL_M_R2: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(r_mag_r);
          o_mul_m     = 16'(r_mag_r);
          o_mul_tag   = MT_R2;
        end
        T_CAL_M_R3: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(r_mag_r);
          o_mul_m     = r2_r;
          o_mul_tag   = MT_R3;
        end
        T_CAL_M_C3_LO: begin
          o_mul_valid = 1'b1;
          o_mul_a     = r3_r;
          o_mul_m     = c3_mag[15:0];
          o_mul_tag   = MT_C3_LO;
        end
        T_CAL_M_C3_HI: begin
          o_mul_valid = 1'b1;
          o_mul_a     = r3_r;
          o_mul_m     = c3_mag[31:16];
          o_mul_tag   = MT_C3_HI;
        end
        default: ;
      endcase
    end
  end

  // Curve sum, in 2^-46 chip
  // Each signed term is registered before it is added, because the sign of
  // the curve coefficient and the 64-bit add in one cycle missed the clock
  // once the calibration sequencer drove the coefficients. The sum is still
  // complete before T_CAL_END.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= i_mul_valid && (i_mul_tag == MT_C1_LO || i_mul_tag == MT_C1_HI ||
          i_mul_tag == MT_C3_LO || i_mul_tag == MT_C3_HI);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mul_valid) begin
      term_first_r <= i_mul_tag == MT_C1_LO;
      case (i_mul_tag)
        MT_C1_LO: term_r <= term(i_mul_p, 10, c1_negative);
        MT_C1_HI: term_r <= term(i_mul_p, 26, c1_negative);
        MT_R2:    r2_r <= i_mul_p[25:10];
        MT_R3:    r3_prod_r <= i_mul_p[28:0];
        MT_C3_LO: term_r <= term(i_mul_p, 0, c3_negative);
        MT_C3_HI: term_r <= term(i_mul_p, 16, c3_negative);
        default:  ;
      endcase
    end
    if (term_valid_r) begin
      acc_r <= (term_first_r ? TAU_ROUND : acc_r) + term_r;
    end
  end

  // Ratio and powers
  always_ff @(posedge i_clk) begin
    if (i_calc) begin
      if (int'(i_step) == T_CAL_SUM) begin
        sum_r     <= (MAG_W + 1)'(i_mag_e) + (MAG_W + 1)'(i_mag_l);
        diff16_r  <= $signed((MAG_W + 5)'(i_mag_e) - (MAG_W + 5)'(i_mag_l)) <<< 4;
        carrier_r <= i_theta_p;
      end

      if (int'(i_step) == T_CAL_CLAMP) begin
        if (diff16_r > bound) begin
          clamp_r <= MAG_W'(bound);
        end else if (diff16_r < -bound) begin
          clamp_r <= MAG_W'(-bound);
        end else begin
          clamp_r <= MAG_W'(diff16_r);
        end
      end

      if (int'(i_step) == T_CAL_R) begin
        r_r          <= (sum_r == '0) ? 18'sd0 : i_ratio;
        r_mag_r      <= (sum_r == '0) ? 13'd0 : 13'(ratio_mag >> 4);
        r_negative_r <= (sum_r != '0) && (i_ratio < 0);
      end

      if (int'(i_step) == T_CAL_R3) begin
        r3_r <= r_negative_r ? -22'(r3_prod_r >> 8) : 22'(r3_prod_r >> 8);
      end
    end
  end

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_calc && int'(i_step) == T_CAL_END;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_calc && int'(i_step) == T_CAL_END) begin
      result_r.ch        <= i_ch;
      result_r.slot      <= i_state.slot;
      result_r.band      <= i_state.band;
      result_r.carr_bias <= carrier_r;
      if (tau > TAU_MAX) begin
        result_r.code_bias <= 16'sh7FFF;
      end else if (tau < TAU_MIN) begin
        result_r.code_bias <= 16'sh8000;
      end else begin
        result_r.code_bias <= 16'(tau);
      end
    end
  end

  assign o_cal_valid  = valid_r;
  assign o_cal_result = result_r;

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

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_cal_valid |=> !o_cal_valid);

  a_curve_slot :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_calc && i_step == '0 |-> int'(i_state.slot) < NUM_SLOTS);

  // The last curve term is summed before the result is taken
  a_sum_ready :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_calc && int'(i_step) == T_CAL_END |-> !term_valid_r);

  // The linear CORDIC saturates below 2 in magnitude, which keeps r^2 in 26 bits
  a_ratio_range :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_calc && int'(i_step) == T_CAL_R |-> ratio_mag < 18'(1 << 17));
`endif

endmodule
