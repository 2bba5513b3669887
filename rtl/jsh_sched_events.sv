// Event slot of the lane scheduler
//
// One register holds the event that goes to the event chain. A start event of
// the command unit takes it first, and otherwise a round-robin pick among the
// channels that are due to stop writes their stop event. We also sample the
// lag of an OVERRUN stop here, from the writer block of its band.
module jsh_sched_events
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    input block_t i_writer_block[NUM_BD],

    // Channels due to stop and their state
    input logic         [NUM_CH-1:0] i_stop_due,
    input stop_reason_e              i_ch_stop_reason[NUM_CH],
    input block_t                    i_ch_next_block [NUM_CH],
    input gen_t                      i_ch_gen        [NUM_CH],
    input ch_cfg_t                   i_ch_cfg        [NUM_CH],

    // Start event of the command unit
    input  logic   i_start_ev_valid,
    input  event_t i_start_ev,
    output logic   o_start_ev_load,
    output logic   o_start_ev_done,

    // Stop written
    output logic         [NUM_CH-1:0] o_stop,
    output stop_reason_e              o_stop_reason,

    output logic   o_ev_valid,
    output event_t o_ev,
    input  logic   i_ev_ready,

    output logic   o_stop_lag_valid,
    output block_t o_stop_lag,
    output logic   o_irq_error_stop
);

  logic [NUM_CH-1:0] stop_mask_r;
  logic [NUM_CH-1:0] stop_select_r;
  logic [NUM_CH-1:0] stop_above_r;
  logic [NUM_CH-1:0] stop_select;
  logic [NUM_CH-1:0] stop_above;
  logic stop_found;
  logic stop_fire;

  logic ev_valid_r;
  event_t ev_r;
  logic ev_free;
  event_t stop_event;
  stop_reason_e stop_reason;
  block_t stop_block;
  logic irq_error_stop_r;

  logic stop_lag_pending_r;
  block_t stop_lag_block_r;
  block_t stop_lag_writer_r;
  block_t stop_writer;
  logic stop_lag_valid_r;
  block_t stop_lag_r;

  // A stop is chosen a cycle ahead and fires only if its channel is still
  // due, so that the choice and the stop event's fields are not in one cycle
  jsh_sched_rr #(
      .NUM_CH(NUM_CH)
  ) u_stop_rr (
      .i_request(i_stop_due),
      .i_mask   (stop_mask_r),
      .o_select (stop_select),
      .o_above  (stop_above)
  );

  assign stop_found = |(stop_select_r & i_stop_due);
  assign o_stop = stop_fire ? stop_select_r : '0;
  assign o_stop_reason = stop_reason;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_mask_r   <= '1;
      stop_select_r <= '0;
      stop_above_r  <= '0;
    end else begin
      stop_select_r <= stop_select;
      stop_above_r  <= stop_above;
      if (stop_fire) begin
        stop_mask_r <= stop_above_r;
      end
    end
  end

  // Writer block of the stopped channel's band. We take it from the input,
  // which the scheduler registers only a cycle later, so that the lag subtract
  // starts from a register instead of behind a band select.
  always_comb begin
    stop_writer = '0;
    for (int band = 0; band < NUM_BD; band++) begin
      if (NUM_BD == 1 || int'(stop_event.band) == band) begin
        stop_writer = i_writer_block[band];
      end
    end
  end

  // Event slot: start events first, then stops
  // A new event waits for the slot to be empty rather than taking it in the
  // cycle the old one leaves. The ready of the event chain is gated by the
  // reset port, whose input delay left that path within 10 ps of the clock,
  // and events are rare enough that the idle cycle costs nothing.
  assign ev_free = !ev_valid_r;
  assign o_start_ev_load = i_start_ev_valid && ev_free;
  assign stop_fire = stop_found && ev_free && !i_start_ev_valid;
  assign o_start_ev_done = ev_valid_r && i_ev_ready && ev_r.kind == EV_START;

  always_comb begin
    stop_reason = STOP_HOST;
    stop_block = '0;
    stop_event = '0;
    stop_event.kind = EV_STOP;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      if (stop_select_r[channel]) begin
        stop_reason = i_ch_stop_reason[channel];
        stop_block = i_ch_next_block[channel];
        stop_event.ch = ch_t'(channel);
        stop_event.gen = i_ch_gen[channel];
        stop_event.band = i_ch_cfg[channel].band;
        stop_event.slot = i_ch_cfg[channel].slot;
        stop_event.mode = i_ch_cfg[channel].mode;
        stop_event.profile = i_ch_cfg[channel].profile;
      end
    end
    stop_event.reason = stop_reason;
    stop_event.sample = {stop_block, BLOCK_SHIFT'(0)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
      ev_r <= '0;
      irq_error_stop_r <= 1'b0;
      stop_lag_pending_r <= 1'b0;
      stop_lag_block_r <= '0;
      stop_lag_writer_r <= '0;
    end else begin
      irq_error_stop_r   <= 1'b0;
      stop_lag_pending_r <= 1'b0;
      if (ev_valid_r && i_ev_ready) begin
        ev_valid_r <= 1'b0;
      end
      if (o_start_ev_load) begin
        ev_valid_r <= 1'b1;
        ev_r <= i_start_ev;
      end else if (stop_fire) begin
        ev_valid_r <= 1'b1;
        ev_r <= stop_event;
        irq_error_stop_r <= stop_reason == STOP_LOST || stop_reason == STOP_OVERRUN ||
            stop_reason == STOP_INPUT_LOST;
        stop_lag_pending_r <= stop_reason == STOP_OVERRUN;
        stop_lag_block_r <= stop_block;
        stop_lag_writer_r <= stop_writer;
      end
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev = ev_r;
  assign o_irq_error_stop = irq_error_stop_r;

  // Lag of an OVERRUN stop, one cycle after the stop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_lag_valid_r <= 1'b0;
      stop_lag_r <= '0;
    end else begin
      stop_lag_valid_r <= stop_lag_pending_r;
      if (stop_lag_pending_r) begin
        stop_lag_r <= stop_lag_writer_r - stop_lag_block_r;
      end
    end
  end

  assign o_stop_lag_valid = stop_lag_valid_r;
  assign o_stop_lag = stop_lag_r;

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

  property p_ev_held;
    @(posedge i_clk) disable iff (!past_valid) o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
        o_ev
    );
  endproperty
  a_ev_held :
  assert property (p_ev_held);

  property p_ev_channel_range;
    @(posedge i_clk) disable iff (!reset_done) o_ev_valid |-> int'(o_ev.ch) < NUM_CH;
  endproperty
  a_ev_channel_range :
  assert property (p_ev_channel_range);
`endif

endmodule
