// Polyphase resampler to 1,024 samples per ms, four inputs per cycle
//
// A rate accumulator places every input on the output time axis. Each input
// adds its tap-weighted value into four running outputs, one accumulator per
// output modulo 4, and when the integer part of the output time steps, the
// oldest output is complete and its accumulator restarts for the output four
// places on. At most one output completes per cycle.
module jsh_acq_resampler
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_acq_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [   FREQ_W-1:0] i_rate,
    input logic [  SHIFT_W-1:0] i_shift,
    input logic [BB_ADDR_W-1:0] i_count,

    input logic                        i_valid,
    input logic                        i_first,
    input mix_sample_t [ACQ_LANES-1:0] i_mixed,

    output logic                       o_valid,
    output logic       [BB_ADDR_W-1:0] o_index,
    output bb_sample_t                 o_sample,
    output logic                       o_clipped,
    output logic                       o_done,
    output logic                       o_busy
);

  localparam int LANE_INDEX_W = $clog2(ACQ_LANES);
  localparam int TIME_W = 2 + PHASE_W;
  localparam int PHASE_BITS = 6;
  localparam int TAP_INDEX_W = 2 + PHASE_BITS;
  localparam int PRODUCT_W = MIX_W + TAP_W;
  localparam int SKIPPED = 2;
  localparam int EMIT_W = BB_ADDR_W + 1;

  typedef logic signed [RS_ACC_W-1:0] acc_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Lane offsets k x R and the group step 4 x R
  logic [ACQ_LANES-1:0][TIME_W-1:0] offset_r;
  logic [TIME_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      step_r   <= '0;
    end else begin
      offset_r[0] <= '0;
      offset_r[1] <= TIME_W'(i_rate);
      offset_r[2] <= TIME_W'({i_rate, 1'b0});
      offset_r[3] <= TIME_W'(i_rate) + TIME_W'({i_rate, 1'b0});
      step_r <= TIME_W'({i_rate, 2'b00});
    end
  end

  // Stage 1: output time of every lane, two integer bits and the tap phase
  logic [TIME_W-1:0] time_r;
  logic [TIME_W-1:0] base;
  logic [1:0] last_whole_r;
  logic s1_valid_r;
  logic s1_first_r;
  logic [ACQ_LANES-1:0][1:0] s1_whole_r;
  logic [ACQ_LANES-1:0][PHASE_BITS-1:0] s1_phase_r;
  logic [1:0] s1_prev_whole_r;
  mix_sample_t [ACQ_LANES-1:0] s1_mixed_r;
  logic [ACQ_LANES-1:0][TIME_W-1:0] lane_time;

  assign base = i_first ? '0 : time_r;

  always_comb begin
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      lane_time[lane] = base + offset_r[lane];
    end
  end

  // The first input of a slot counts as a step from whole part 3, which
  // completes a dummy output that is skipped with the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
      last_whole_r <= '0;
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s1_first_r <= i_valid && i_first;
      if (i_valid) begin
        time_r <= base + step_r;
        last_whole_r <= lane_time[ACQ_LANES-1][TIME_W-1-:2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        s1_whole_r[lane] <= lane_time[lane][TIME_W-1-:2];
        s1_phase_r[lane] <= lane_time[lane][PHASE_W-1-:PHASE_BITS];
      end
      s1_prev_whole_r <= i_first ? 2'd3 : last_whole_r;
      s1_mixed_r <= i_mixed;
    end
  end

  // Stage 2: step detection and tap lookup
  logic [ACQ_LANES-1:0] lane_step;
  logic any_step;
  logic [LANE_INDEX_W-1:0] step_lane;
  logic [1:0] done_acc;
  logic [ACQ_LANES-1:0][ACQ_LANES-1:0] early;

  always_comb begin
    lane_step[0] = (s1_whole_r[0] != s1_prev_whole_r);
    for (int lane = 1; lane < ACQ_LANES; lane++) begin
      lane_step[lane] = (s1_whole_r[lane] != s1_whole_r[lane-1]);
    end
    any_step  = |lane_step;
    step_lane = '0;
    for (int lane = ACQ_LANES - 1; lane >= 0; lane--) begin
      if (lane_step[lane]) begin
        step_lane = LANE_INDEX_W'(lane);
      end
    end
    done_acc = s1_prev_whole_r - 2'd1;
    for (int lane = 1; lane < ACQ_LANES; lane++) begin
      if (step_lane == LANE_INDEX_W'(lane)) begin
        done_acc = s1_whole_r[lane-1] - 2'd1;
      end
    end
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      for (int acc = 0; acc < ACQ_LANES; acc++) begin
        early[lane][acc] = any_step && (done_acc == 2'(acc)) && (LANE_INDEX_W'(lane) < step_lane);
      end
    end
  end

  logic s2_valid_r;
  logic s2_first_r;
  logic s2_step_r;
  logic [1:0] s2_done_acc_r;
  logic [ACQ_LANES-1:0][ACQ_LANES-1:0] s2_early_r;
  tap_t [ACQ_LANES-1:0][ACQ_LANES-1:0] s2_tap_r;
  mix_sample_t [ACQ_LANES-1:0] s2_mixed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_first_r <= 1'b0;
      s2_step_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_first_r <= s1_first_r;
      s2_step_r  <= s1_valid_r && any_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        for (int acc = 0; acc < ACQ_LANES; acc++) begin
          logic [TAP_INDEX_W-1:0] tap_index;
          tap_index = {s1_whole_r[lane] + 2'd2 - 2'(acc), s1_phase_r[lane]};
          s2_tap_r[lane][acc] <= ACQ_TAPS[tap_index];
        end
      end
      s2_done_acc_r <= done_acc;
      s2_early_r <= early;
      s2_mixed_r <= s1_mixed_r;
    end
  end

  // Stage 3: tap products
  logic s3_valid_r;
  logic s3_first_r;
  logic s3_step_r;
  logic [1:0] s3_done_acc_r;
  logic [ACQ_LANES-1:0][ACQ_LANES-1:0] s3_early_r;
  product_t [ACQ_LANES-1:0][ACQ_LANES-1:0] s3_prod_i_r;
  product_t [ACQ_LANES-1:0][ACQ_LANES-1:0] s3_prod_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_first_r <= 1'b0;
      s3_step_r  <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_first_r <= s2_first_r;
      s3_step_r  <= s2_valid_r && s2_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        for (int acc = 0; acc < ACQ_LANES; acc++) begin
          s3_prod_i_r[lane][acc] <= s2_tap_r[lane][acc] * s2_mixed_r[lane].i;
          s3_prod_q_r[lane][acc] <= s2_tap_r[lane][acc] * s2_mixed_r[lane].q;
        end
      end
      s3_done_acc_r <= s2_done_acc_r;
      s3_early_r <= s2_early_r;
    end
  end

  // Stage 4: sums per accumulator, inputs before the step apart. Only the
  // completing accumulator has early inputs, so each lane gives one early term.
  acc_t [ACQ_LANES-1:0][ACQ_LANES-1:0] term_i;
  acc_t [ACQ_LANES-1:0][ACQ_LANES-1:0] term_q;
  acc_t [ACQ_LANES-1:0] early_term_i;
  acc_t [ACQ_LANES-1:0] early_term_q;
  acc_t [ACQ_LANES-1:0] sum_i;
  acc_t [ACQ_LANES-1:0] sum_q;
  acc_t early_i;
  acc_t early_q;

  always_comb begin
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      early_term_i[lane] = '0;
      early_term_q[lane] = '0;
      for (int acc = 0; acc < ACQ_LANES; acc++) begin
        term_i[lane][acc] = s3_early_r[lane][acc] ? '0 : acc_t'(s3_prod_i_r[lane][acc]);
        term_q[lane][acc] = s3_early_r[lane][acc] ? '0 : acc_t'(s3_prod_q_r[lane][acc]);
        if (s3_early_r[lane][acc]) begin
          early_term_i[lane] = acc_t'(s3_prod_i_r[lane][acc]);
          early_term_q[lane] = acc_t'(s3_prod_q_r[lane][acc]);
        end
      end
    end
    for (int acc = 0; acc < ACQ_LANES; acc++) begin
      sum_i[acc] = (term_i[0][acc] + term_i[1][acc]) + (term_i[2][acc] + term_i[3][acc]);
      sum_q[acc] = (term_q[0][acc] + term_q[1][acc]) + (term_q[2][acc] + term_q[3][acc]);
    end
    early_i = (early_term_i[0] + early_term_i[1]) + (early_term_i[2] + early_term_i[3]);
    early_q = (early_term_q[0] + early_term_q[1]) + (early_term_q[2] + early_term_q[3]);
  end

  logic s4_valid_r;
  logic s4_first_r;
  logic s4_step_r;
  logic [ACQ_LANES-1:0] s4_done_hot_r;
  acc_t [ACQ_LANES-1:0] s4_sum_i_r;
  acc_t [ACQ_LANES-1:0] s4_sum_q_r;
  acc_t s4_early_i_r;
  acc_t s4_early_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_first_r <= 1'b0;
      s4_step_r <= 1'b0;
      s4_done_hot_r <= '0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_first_r <= s3_first_r;
      s4_step_r  <= s3_valid_r && s3_step_r;
      for (int acc = 0; acc < ACQ_LANES; acc++) begin
        s4_done_hot_r[acc] <= s3_valid_r && s3_step_r && (s3_done_acc_r == 2'(acc));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_sum_i_r   <= sum_i;
      s4_sum_q_r   <= sum_q;
      s4_early_i_r <= early_i;
      s4_early_q_r <= early_q;
    end
  end

  // Shift and rounding offset
  acc_t half_r;
  logic [SHIFT_W-1:0] shift_r;

  // The shift holds for a whole search, so a local copy and the rounding
  // offset are registered here to keep the shift decode and its fan-out off
  // the output sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
      half_r  <= '0;
    end else begin
      shift_r <= i_shift;
      half_r  <= (i_shift == '0) ? '0 : acc_t'(1) <<< (i_shift - 1'b1);
    end
  end

  // Stage 5: accumulators and the completed output
  acc_t [ACQ_LANES-1:0] acc_i_r;
  acc_t [ACQ_LANES-1:0] acc_q_r;
  acc_t [ACQ_LANES-1:0] held_i;
  acc_t [ACQ_LANES-1:0] held_q;
  logic s5_valid_r;
  acc_t s5_held_i_r;
  acc_t s5_held_q_r;
  acc_t s5_early_i_r;
  acc_t s5_early_q_r;

  always_comb begin
    for (int acc = 0; acc < ACQ_LANES; acc++) begin
      held_i[acc] = s4_first_r ? '0 : acc_i_r[acc];
      held_q[acc] = s4_first_r ? '0 : acc_q_r[acc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_i_r <= '0;
      acc_q_r <= '0;
      s5_valid_r <= 1'b0;
      s5_held_i_r <= '0;
      s5_held_q_r <= '0;
      s5_early_i_r <= '0;
      s5_early_q_r <= '0;
    end else begin
      s5_valid_r <= s4_valid_r && s4_step_r;
      if (s4_valid_r) begin
        for (int acc = 0; acc < ACQ_LANES; acc++) begin
          // The finished accumulator is decoded a stage early, and its sum
          // with the early taps is left to stage 6, because the select fans
          // out to every bit of the output. The rounding offset joins the
          // early taps here, which leaves one add for stage 6.
          if (s4_done_hot_r[acc]) begin
            acc_i_r[acc] <= s4_sum_i_r[acc];
            acc_q_r[acc] <= s4_sum_q_r[acc];
            s5_held_i_r  <= held_i[acc];
            s5_held_q_r  <= held_q[acc];
            s5_early_i_r <= s4_early_i_r + half_r;
            s5_early_q_r <= s4_early_q_r + half_r;
          end else begin
            acc_i_r[acc] <= held_i[acc] + s4_sum_i_r[acc];
            acc_q_r[acc] <= held_q[acc] + s4_sum_q_r[acc];
          end
        end
      end
    end
  end

  // Stage 6: output sum, stage 7: shift and clamp
  logic s6_valid_r;
  acc_t s6_i_r;
  acc_t s6_q_r;

  // The sum is taken in every cycle, without the valid as an enable, to keep
  // that select off its 64 bits. Stage 7 reads it only when it is valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s6_i_r <= s5_held_i_r + s5_early_i_r;
    s6_q_r <= s5_held_q_r + s5_early_q_r;
  end

  function automatic logic signed [BB_W-1:0] clamp(input acc_t value);
    if (value > acc_t'(BB_MAX)) begin
      return BB_W'(BB_MAX);
    end else if (value < -acc_t'(BB_MAX)) begin
      return -BB_W'(BB_MAX);
    end
    return BB_W'(value);
  endfunction

  function automatic logic outside(input acc_t value);
    return (value > acc_t'(BB_MAX)) || (value < -acc_t'(BB_MAX));
  endfunction

  // Outputs: the first two completions of a slot are skipped
  logic [EMIT_W-1:0] emitted_r;
  logic out_valid_r;
  logic [BB_ADDR_W-1:0] out_index_r;
  bb_sample_t out_sample_r;
  logic out_clipped_r;
  logic done_r;
  logic [EMIT_W-1:0] position;

  assign position = emitted_r - EMIT_W'(SKIPPED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emitted_r <= '0;
      out_valid_r <= 1'b0;
      out_index_r <= '0;
      out_sample_r <= '0;
      out_clipped_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      out_valid_r <= 1'b0;
      done_r <= 1'b0;
      if (s1_first_r) begin
        emitted_r <= '0;
      end else if (s6_valid_r && (position != EMIT_W'(i_count))) begin
        emitted_r <= emitted_r + 1'b1;
        if (emitted_r >= EMIT_W'(SKIPPED)) begin
          out_valid_r <= 1'b1;
          out_index_r <= BB_ADDR_W'(position);
          out_sample_r <= '{q: clamp(s6_q_r >>> shift_r), i: clamp(s6_i_r >>> shift_r)};
          out_clipped_r <= outside(s6_q_r >>> shift_r) || outside(s6_i_r >>> shift_r);
          done_r <= (position == EMIT_W'(i_count) - 1'b1);
        end
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_index = out_index_r;
  assign o_sample = out_sample_r;
  assign o_clipped = out_clipped_r;
  assign o_done = done_r;
  assign o_busy = s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r || s6_valid_r;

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

  a_one_step_per_group :
  assert property (@(posedge i_clk) disable iff (!reset_done) s1_valid_r && !s1_first_r |-> $onehot0(
      lane_step
  ));

  a_rate_range :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid |-> (i_rate <= 32'h4000_0000));

  a_first_resets :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_first |-> i_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid |-> (int'(i_count) <= ACQ_MAX_MS * FFT_N));
`endif

endmodule
