// C/N0 estimator and LOST count of a closing window
//
// Each window adds its scaled prompt and noise-arm powers to the period sums.
// When a period of 50 ms or more ends, the estimate is formed from the log2 of
// the power excess over the noise, filtered, compared with the code-lock and
// LOST thresholds, and the LOST count of a closed-loop channel is advanced.
// The module runs on the loop processor's step counter and returns the loop
// state with its own fields updated.
module jsh_loop_cn0
  import jsh_pkg::*;
  import jsh_loop_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_calc,
    input  logic        [ STEP_W-1:0] i_step,
    input  loop_state_t               i_state,
    input  logic        [        3:0] i_nw,
    input  logic        [       31:0] i_cn0_lost,
    input  logic        [       15:0] i_lost_ms,
    input  logic        [  MAG_W-1:0] i_mag_p,
    input  logic        [  MAG_W-1:0] i_mag_n,
    input  logic                      i_mul_valid,
    input  logic        [   MT_W-1:0] i_mul_tag,
    input  logic signed [ACC48_W-1:0] i_mul_p,
    output logic                      o_mul_valid,
    output logic signed [       21:0] o_mul_a,
    output logic        [       15:0] o_mul_m,
    output logic        [        4:0] o_mul_shift,
    output logic        [   MT_W-1:0] o_mul_tag,
    output loop_state_t               o_state
);

  import jsh_loop_tables_pkg::CN0_OFFSET;

  logic [4:0] sh_r;
  logic [PERIOD_MS_W-1:0] period_ms_r;
  logic [15:0] mp_r;
  logic [15:0] mn_r;
  logic period_start_r;
  logic period_end_r;
  logic power_pos_r;
  logic [POWER_W-1:0] x_pow_r;
  logic [5:0] len_x_r;
  logic [5:0] len_n_r;
  logic signed [15:0] log_x_r;
  logic signed [15:0] log_n_r;
  logic signed [15:0] log_diff_r;
  logic [CN0_W-1:0] cn0_new_r;
  logic [POWER_W-1:0] sq_p_r;
  logic [POWER_W-1:0] sq_n_r;
  logic signed [ACC48_W-1:0] cn0_mul_r;

  // Magnitude shift for the period, from the larger of the two magnitudes so that a strong
  // prompt does not saturate
  logic [5:0] len_mp;
  logic [5:0] len_mn;
  logic [5:0] len_max;
  logic [4:0] sh_new;

  assign len_mp  = bit_length(POWER_W'(i_mag_p));
  assign len_mn  = bit_length(POWER_W'(i_mag_n));
  assign len_max = (len_mp > len_mn) ? len_mp : len_mn;
  assign sh_new  = (len_max > 6'd14) ? 5'(len_max - 6'd14) : 5'd0;

  // Candidate, with the offset table read by compare because 11 entries do
  // not fill the index
  logic [15:0] cn0_offset;
  logic signed [ACC48_W-1:0] cn0_sum;
  logic signed [16:0] cn0_delta;

  always_comb begin
    cn0_offset = '0;
    for (int n = 0; n < $size(CN0_OFFSET); n++) begin
      if (4'(n) == i_nw) begin
        cn0_offset = CN0_OFFSET[n];
      end
    end
  end

  assign cn0_sum   = cn0_mul_r + ACC48_W'(cn0_offset);
  assign cn0_delta = $signed({1'b0, cn0_new_r}) - $signed({1'b0, i_state.cn0});

  // Multiplier issue
  always_comb begin
    o_mul_valid = 1'b0;
    o_mul_a     = '0;
    o_mul_m     = '0;
    o_mul_shift = 5'd8;
    o_mul_tag   = MT_SQP;
    if (i_calc) begin
      case (int'(i_step))
        T_M_SQP: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'({1'b0, mp_r});
          o_mul_m     = mp_r;
          o_mul_tag   = MT_SQP;
        end
        T_M_SQN: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'({1'b0, mn_r});
          o_mul_m     = mn_r;
          o_mul_tag   = MT_SQN;
        end
        T_M_CN0: begin
          o_mul_valid = 1'b1;
          o_mul_a     = 22'(log_diff_r);
          o_mul_m     = 16'd24660;
          o_mul_shift = 5'd21;
          o_mul_tag   = MT_CN0;
        end
        default: ;
      endcase
    end
  end

  // Multiplier results
  always_ff @(posedge i_clk) begin
    if (i_mul_valid) begin
      case (i_mul_tag)
        MT_SQP:  sq_p_r <= POWER_W'(i_mul_p);
        MT_SQN:  sq_n_r <= POWER_W'(i_mul_p);
        MT_CN0:  cn0_mul_r <= i_mul_p;
        default: ;
      endcase
    end
  end

  // Period arithmetic
  always_ff @(posedge i_clk) begin
    if (i_calc) begin
      if (int'(i_step) == T_SH) begin
        period_start_r <= (i_state.per_ms == '0) || (i_state.per_nw != i_nw);
        sh_r <= ((i_state.per_ms == '0) || (i_state.per_nw != i_nw)) ? sh_new : i_state.per_sh;
      end

      if (int'(i_step) == T_MPN) begin
        mp_r <= sat16(i_mag_p >> sh_r);
        mn_r <= sat16(i_mag_n >> sh_r);
      end

      if (int'(i_step) == T_X) begin
        period_end_r <= (i_state.per_ms >= PERIOD_MS_W'(CN0_PERIOD_MS));
        period_ms_r  <= i_state.per_ms;
        power_pos_r  <= (i_state.ps > i_state.ns);
        x_pow_r      <= i_state.ps - i_state.ns;
      end

      if (int'(i_step) == T_LOG1) begin
        len_x_r <= bit_length(x_pow_r);
        len_n_r <= bit_length(i_state.ns);
      end

      if (int'(i_step) == T_LOG2) begin
        log_x_r <= log2q(x_pow_r, len_x_r);
        log_n_r <= log2q(i_state.ns, len_n_r);
      end

      if (int'(i_step) == T_LDIFF) begin
        log_diff_r <= log_x_r - log_n_r;
      end

      if (int'(i_step) == T_CN0) begin
        if (!power_pos_r || len_n_r == 6'd0 || cn0_sum < 0) begin
          cn0_new_r <= '0;
        end else if (cn0_sum > 48'sd65535) begin
          cn0_new_r <= 16'hFFFF;
        end else begin
          cn0_new_r <= 16'(cn0_sum);
        end
      end
    end
  end

  // State updates
  always_comb begin
    o_state = i_state;
    if (i_calc) begin
      if (int'(i_step) == T_PWR) begin
        if (period_start_r) begin
          o_state.ps     = sq_p_r;
          o_state.ns     = sq_n_r;
          o_state.per_ms = PERIOD_MS_W'(i_nw);
          o_state.per_nw = i_nw;
          o_state.per_sh = sh_r;
        end else begin
          o_state.ps     = i_state.ps + sq_p_r;
          o_state.ns     = i_state.ns + sq_n_r;
          o_state.per_ms = i_state.per_ms + PERIOD_MS_W'(i_nw);
        end
      end

      if (int'(i_step) == T_CNF && period_end_r) begin
        o_state.per_ms = '0;
        o_state.cn0_valid = 1'b1;
        o_state.cn0 = i_state.cn0_valid ? 16'($signed({1'b0, i_state.cn0}) + (cn0_delta >>> 2)) :
            cn0_new_r;
      end

      if (int'(i_step) == T_CNF + 1 && period_end_r) begin
        o_state.code_lock = (i_state.cn0 >= i_cn0_lost[31:16]);
        if (i_state.cn0 < i_cn0_lost[15:0]) begin
          o_state.lost_ms = i_state.lost_ms + 16'(period_ms_r);
          if (i_state.mode == MODE_CLOSED && i_state.lost_ms + 16'(period_ms_r) >= i_lost_ms) begin
            o_state.trk = TRK_LOST;
          end
        end else begin
          o_state.lost_ms = '0;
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

  // A period ends at CN0_PERIOD_MS or more and a window adds at most 10, so the count never wraps
  a_period_bound :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_calc |-> i_state.per_ms < PERIOD_MS_W'(CN0_PERIOD_MS + 10));
`endif

endmodule
