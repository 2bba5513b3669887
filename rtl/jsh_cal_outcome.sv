// Abort causes and outcome of a calibration run
//
// We time each step of the run against the run's timeout, and an input-lost
// pulse counts only once it has settled for LOST_SETTLE cycles. The first
// cause before the commit aborts the run, and of several in one cycle the one
// with the lowest CAL_STATUS outcome code is kept. At the end of the run the
// outcome is set and the done or abort interrupt raised.
module jsh_cal_outcome
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input logic                 i_clear,
    input logic                 i_timer_clear,
    input logic                 i_running,
    input logic                 i_committed,
    input logic                 i_finish,
    input logic                 i_enabled,
    input logic                 i_markers_seen,
    input logic [         31:0] i_timeout,
    input logic [     CH_W-1:0] i_base,
    input logic [NUM_SLOTS-1:0] i_started,

    // Causes
    input logic         i_abort,
    input logic         i_stop_valid,
    input ch_t          i_stop_ch,
    input stop_reason_e i_stop_reason,
    input logic         i_adc_in_reset,
    input logic         i_input_lost,
    input logic         i_overflow,
    input logic         i_start_refused,

    output logic       o_aborting,
    output logic [3:0] o_outcome,
    output logic       o_irq_done,
    output logic       o_irq_abort
);

  localparam int LOST_SETTLE = 8;

  // Outcome codes of CAL_STATUS
  localparam logic [3:0] OUT_DONE = 4'd1;
  localparam logic [3:0] OUT_HOST = 4'd2;
  localparam logic [3:0] OUT_CHANNEL = 4'd3;
  localparam logic [3:0] OUT_ADC_RESET = 4'd4;
  localparam logic [3:0] OUT_INPUT_LOST = 4'd5;
  localparam logic [3:0] OUT_TIMEOUT = 4'd6;
  localparam logic [3:0] OUT_START = 4'd7;
  localparam logic [3:0] OUT_MARKER = 4'd8;

  logic aborting_r;
  logic [3:0] outcome_r;
  logic [31:0] timer_r;
  logic lost_pending_r;
  logic [3:0] lost_settle_r;
  logic [3:0] cause;
  logic abortable;
  logic irq_done_r;
  logic irq_abort_r;

  assign abortable = i_running && !i_committed && !aborting_r;

  // A stop of a channel that the run started
  logic stop_member_valid;
  logic [CH_W-1:0] stop_offset;
  logic channel_stopped;

  assign stop_offset = i_stop_ch - i_base;

  always_comb begin
    stop_member_valid = 1'b0;
    for (int member = 0; member < NUM_SLOTS; member++) begin
      if (int'(stop_offset) == member && i_started[member]) begin
        stop_member_valid = 1'b1;
      end
    end
  end

  assign channel_stopped = i_stop_valid && stop_member_valid &&
      (i_stop_reason == STOP_HOST || i_stop_reason == STOP_LOST || i_stop_reason == STOP_OVERRUN);

  // Causes, lowest code first
  always_comb begin
    cause = '0;
    if (i_abort) cause = OUT_HOST;
    else if (channel_stopped) cause = OUT_CHANNEL;
    else if (i_adc_in_reset) cause = OUT_ADC_RESET;
    else if (lost_pending_r && lost_settle_r == '0) cause = OUT_INPUT_LOST;
    else if (timer_r >= i_timeout) cause = OUT_TIMEOUT;
    else if (i_overflow) cause = OUT_TIMEOUT;
    else if (i_start_refused) cause = OUT_START;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborting_r <= 1'b0;
      outcome_r <= '0;
      timer_r <= '0;
      lost_pending_r <= 1'b0;
      lost_settle_r <= '0;
      irq_done_r <= 1'b0;
      irq_abort_r <= 1'b0;
    end else begin
      irq_done_r  <= 1'b0;
      irq_abort_r <= 1'b0;

      // Timer and the settling of an input-lost pulse
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
      if (abortable && i_input_lost && !lost_pending_r) begin
        lost_pending_r <= 1'b1;
        lost_settle_r  <= 4'(LOST_SETTLE - 1);
      end else if (lost_pending_r && lost_settle_r != '0) begin
        lost_settle_r <= lost_settle_r - 1'b1;
      end

      if (abortable && cause != '0) begin
        aborting_r <= 1'b1;
        outcome_r  <= cause;
      end

      if (i_clear || i_timer_clear) begin
        timer_r <= '0;
      end
      if (i_clear) begin
        aborting_r <= 1'b0;
        lost_pending_r <= 1'b0;
        outcome_r <= '0;
      end

      // A marker still missing at the end of the wait, for example behind a
      // held input FIFO, ends the run with its own cause, committed or not
      if (i_finish) begin
        if (aborting_r) begin
          irq_abort_r <= 1'b1;
        end else if (i_enabled && !i_markers_seen) begin
          outcome_r   <= OUT_MARKER;
          irq_abort_r <= 1'b1;
        end else if (i_committed) begin
          outcome_r  <= OUT_DONE;
          irq_done_r <= 1'b1;
        end else begin
          irq_abort_r <= 1'b1;
        end
      end
    end
  end

  assign o_aborting  = aborting_r;
  assign o_outcome   = outcome_r;
  assign o_irq_done  = irq_done_r;
  assign o_irq_abort = irq_abort_r;

endmodule
