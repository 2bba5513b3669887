// Calibration markers of one band
//
// Once a run is past its configuration, the first marker is S0 and the next
// is S1, and they bound the interval in which the loop processor takes
// calibration results. A run that enabled the generator and ends without S1
// leaves a guard behind, which holds the next run's enable until the sample
// index has passed the point where a late marker of that run could arrive. A
// run with an interval also holds the next enable until the index is
// SPACING_SAMPLES past the interval's end.
module jsh_cal_markers
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Band state
    input sidx_t i_sample_index,
    input logic  i_marker_valid,
    input sidx_t i_marker_index,
    input logic  i_input_lost,
    input logic  i_adc_in_reset,

    // Run control
    input logic       i_clear,
    input logic       i_armed,
    input logic       i_finish,
    input logic       i_enabled,
    input logic [7:0] i_latency,

    // Markers, interval and guard
    output logic  o_s0_valid,
    output sidx_t o_s0,
    output logic  o_s1_valid,
    output sidx_t o_s1,
    output logic  o_active,
    output sidx_t o_end,
    output logic  o_guard_open
);

  localparam int GUARD_SAMPLES = 16;
  localparam int SPACING_SAMPLES = 8192;
  localparam sidx_t OPEN_END = '1;
  localparam int SAMPLE_HALF_W = SAMPLE_IDX_W / 2;

  // Markers and interval
  logic s0_valid_r;
  sidx_t s0_r;
  logic s1_valid_r;
  sidx_t s1_r;
  logic active_r;
  sidx_t end_r;

  // Guard against a late marker of an earlier run
  logic guard_r;
  sidx_t guard_index_r;
  logic [2:0] guard_cmp_r;
  logic [1:0] guard_settle_r;
  logic guard_passed;

  // Spacing after the interval of the last run
  logic space_r;
  logic space_load_r;
  sidx_t space_index_r;
  logic [2:0] space_cmp_r;
  logic space_passed;

  // Index against a mark in halves, one bit each: high half above, high half
  // equal, low half at or above
  function automatic logic [2:0] halves_cmp(input sidx_t index, input sidx_t mark);
    return {
      index[SAMPLE_IDX_W-1:SAMPLE_HALF_W] > mark[SAMPLE_IDX_W-1:SAMPLE_HALF_W],
      index[SAMPLE_IDX_W-1:SAMPLE_HALF_W] == mark[SAMPLE_IDX_W-1:SAMPLE_HALF_W],
      index[SAMPLE_HALF_W-1:0] >= mark[SAMPLE_HALF_W-1:0]
    };
  endfunction

  function automatic logic halves_passed(input logic [2:0] cmp);
    return cmp[2] || (cmp[1] && cmp[0]);
  endfunction

  // The sample index passed the marks, compared a cycle late
  always_ff @(posedge i_clk) begin
    guard_cmp_r <= halves_cmp(i_sample_index, guard_index_r);
    space_cmp_r <= halves_cmp(i_sample_index, space_index_r);
  end

  assign guard_passed = guard_settle_r == '0 && halves_passed(guard_cmp_r);
  assign space_passed = guard_settle_r == '0 && halves_passed(space_cmp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      s0_r <= '0;
      s1_valid_r <= 1'b0;
      s1_r <= '0;
      active_r <= 1'b0;
      end_r <= OPEN_END;
      guard_r <= 1'b0;
      guard_index_r <= '0;
      guard_settle_r <= '0;
      space_r <= 1'b0;
      space_load_r <= 1'b0;
      space_index_r <= '0;
    end else begin
      // Late-marker guard: a marker while no run waits for S0 is the late one,
      // and an ADC reset flushes it
      if (guard_settle_r != '0) begin
        guard_settle_r <= guard_settle_r - 1'b1;
      end
      if (i_adc_in_reset || (i_marker_valid && !i_armed)) begin
        guard_r <= 1'b0;
      end else if (guard_r && i_input_lost) begin
        guard_index_r  <= i_sample_index + SAMPLE_IDX_W'(GUARD_SAMPLES);
        guard_settle_r <= 2'd2;
      end

      // The first marker after the enable is S0 and the next S1
      if (i_marker_valid && i_armed) begin
        if (!s0_valid_r) begin
          s0_valid_r <= 1'b1;
          s0_r <= i_marker_index;
          active_r <= 1'b1;
          end_r <= OPEN_END;
        end else if (!s1_valid_r) begin
          s1_valid_r <= 1'b1;
          s1_r <= i_marker_index;
          end_r <= i_marker_index + SAMPLE_IDX_W'(i_latency) + 1'b1;
        end
      end

      if (i_clear) begin
        s0_valid_r <= 1'b0;
        s1_valid_r <= 1'b0;
      end

      // End of the run: close an open interval and set the guard if S1 is missing
      if (i_finish) begin
        active_r <= 1'b0;
        if (s0_valid_r && !s1_valid_r) begin
          end_r <= i_sample_index + SAMPLE_IDX_W'(i_latency) + 1'b1;
        end
        if (i_enabled && !s1_valid_r) begin
          guard_r <= 1'b1;
          guard_index_r <= i_sample_index + SAMPLE_IDX_W'(GUARD_SAMPLES);
          guard_settle_r <= 2'd2;
        end
        if (s0_valid_r) begin
          space_load_r   <= 1'b1;
          guard_settle_r <= 2'd2;
        end
      end

      // The spacing mark is taken from the end a cycle later, once a missing
      // S1 has given it
      if (space_load_r) begin
        space_r <= 1'b1;
        space_load_r <= 1'b0;
        space_index_r <= end_r + SAMPLE_IDX_W'(SPACING_SAMPLES);
      end
    end
  end

  assign o_s0_valid = s0_valid_r;
  assign o_s0 = s0_r;
  assign o_s1_valid = s1_valid_r;
  assign o_s1 = s1_r;
  assign o_active = active_r;
  assign o_end = end_r;
  assign o_guard_open = (!guard_r || guard_passed) && (!space_r || space_passed);

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;

  // Every property here looks at one edge only
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A new S0 lies at or past the spacing mark of the last interval
  a_s0_spaced :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_marker_valid && i_armed && !s0_valid_r && space_r && !space_load_r |->
      i_marker_index >= space_index_r);
`endif

endmodule
