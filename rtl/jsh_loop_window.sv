// Window bookkeeping of the loop processor
//
// We hold the pending symbol-sync switch of every channel and the last two
// calibration intervals of every band in flops beside the state RAM. For the
// event in hand the module tells whether a switch closes its window, waits a
// symbol or is dropped, which coherent length and sync flag follow, and
// whether the dump is coasted.
module jsh_loop_window
  import jsh_pkg::*;
#(
    localparam int CH_BITS = $clog2(NUM_CHANNELS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_sym_valid,
    input  sym_switch_t                 i_sym,
    input  logic        [NUM_BANDS-1:0] i_cal_active,
    input  sidx_t                       i_cal_start  [NUM_BANDS],
    input  sidx_t                       i_cal_end    [NUM_BANDS],
    input  logic        [          3:0] i_cal_epoch0 [NUM_BANDS],
    input  logic                        i_take,
    input  logic        [  CH_BITS-1:0] i_take_ch,
    input  logic        [  CH_BITS-1:0] i_ch,
    input  gen_t                        i_gen,
    input  logic        [  EPOCH_W-1:0] i_epoch,
    input  logic        [   BAND_W-1:0] i_band,
    input  sidx_t                       i_sample,
    input  sidx_t                       i_prev_sample,
    input  logic                        i_hold_sync,
    input  logic                        i_release,
    input  logic                        i_release_defer,
    input  logic                        i_rearm,
    input  logic        [          3:0] i_rearm_coh,
    output logic                        o_hit,
    output logic                        o_defer,
    output logic                        o_drop,
    output logic        [          3:0] o_coh,
    output logic                        o_sync,
    output logic                        o_coast,
    output logic        [          3:0] o_cal_epoch0
);

  // Symbol-sync switches
  logic [NUM_CHANNELS-1:0] sw_pending_r;
  logic [NUM_CHANNELS-1:0] sw_toggle_r;
  gen_t sw_gen_r[NUM_CHANNELS];
  logic [EPOCH_W-1:0] sw_epoch_r[NUM_CHANNELS];
  logic [3:0] sw_coh_r[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] sw_sync_r;
  logic sw_toggle_snap_r;

  // Calibration intervals, the latest and the one before it
  sidx_t cal_start_r[NUM_BANDS];
  sidx_t cal_end_r[NUM_BANDS];
  logic [NUM_BANDS-1:0] cal_valid_r;
  sidx_t older_start_r[NUM_BANDS];
  sidx_t older_end_r[NUM_BANDS];
  logic [NUM_BANDS-1:0] older_valid_r;
  logic [NUM_BANDS-1:0] cal_active_r;

  // Channel selects
  logic [NUM_CHANNELS-1:0] ev_hot_r;
  logic [NUM_CHANNELS-1:0] take_hot;
  logic ev_pending;
  gen_t ev_gen;
  logic [EPOCH_W-1:0] ev_epoch;
  logic [3:0] ev_coh;
  logic ev_sync;
  logic ev_toggle;
  logic take_toggle;

  // The arrays are read through a decoded channel and an AND-OR tree. A plain
  // index could pass the end of 48 or 14 entries, where synthesis may return
  // anything, and a compare chain would put one mux per channel on the path.
  // The event's one-hot is registered at the take, when i_ch loads from
  // i_take_ch, to keep the decode off the reads and the write enables.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      take_hot[c] = CH_BITS'(c) == i_take_ch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      ev_hot_r <= take_hot;
    end
  end

  always_comb begin
    ev_gen   = '0;
    ev_epoch = '0;
    ev_coh   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ev_gen   = ev_gen | (sw_gen_r[c] & {GEN_W{ev_hot_r[c]}});
      ev_epoch = ev_epoch | (sw_epoch_r[c] & {EPOCH_W{ev_hot_r[c]}});
      ev_coh   = ev_coh | (sw_coh_r[c] & {4{ev_hot_r[c]}});
    end
  end

  assign ev_pending = |(sw_pending_r & ev_hot_r);
  assign ev_sync = |(sw_sync_r & ev_hot_r);
  assign ev_toggle = |(sw_toggle_r & ev_hot_r);
  assign take_toggle = |(sw_toggle_r & take_hot);

  // Switch of the event. The switch epoch may lie past the 32-bit wrap, so it
  // is behind the dump when the difference modulo 2^32 has its top bit set.
  // A sync switch due while i_hold_sync is set waits one symbol.
  logic sw_match;
  logic sw_due;
  logic [EPOCH_W-1:0] sw_ahead;
  logic [EPOCH_W-1:0] next_symbol;
  logic kept;
  logic release_now;
  logic defer_now;
  logic rearm_now;

  assign sw_match = ev_pending && ev_gen == i_gen;
  assign sw_ahead = ev_epoch - i_epoch;
  assign sw_due = sw_match && ev_epoch == i_epoch;
  assign o_hit = sw_due && !(ev_sync && i_hold_sync);
  assign o_defer = sw_due && ev_sync && i_hold_sync;
  assign o_drop = sw_match && sw_ahead[EPOCH_W-1];
  assign o_sync = ev_sync;

  always_comb begin
    o_coh = ev_coh;
    if (o_coh == 4'd0 || o_coh > 4'd10) begin
      o_coh = 4'd1;
    end
  end

  // Pending flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_pending_r <= '0;
      sw_toggle_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_sym_valid && 32'(i_sym.ch) == c) begin
          sw_pending_r[c] <= 1'b1;
          sw_toggle_r[c]  <= ~sw_toggle_r[c];
        end
      end

      // A switch that arrived while this event was in flight stays pending
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ev_hot_r[c] && release_now) begin
          sw_pending_r[c] <= 1'b0;
        end
        if (ev_hot_r[c] && rearm_now) begin
          sw_pending_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      sw_toggle_snap_r <= take_toggle;
    end
  end

  // Switch contents. A waiting switch moves on by one symbol unless a new one replaced it,
  // and a channel that leaves PLL gets its switch back one symbol on unless another waits.
  assign next_symbol = i_epoch + EPOCH_W'(10);
  assign kept = ev_toggle == sw_toggle_snap_r;
  assign release_now = i_release && !i_release_defer && kept &&
      !(i_sym_valid && CH_BITS'(i_sym.ch) == i_ch);
  assign defer_now = i_release && i_release_defer && kept;
  assign rearm_now = i_rearm && kept && !(i_sym_valid && CH_BITS'(i_sym.ch) == i_ch) &&
      (!sw_match || (i_release && !i_release_defer));

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ev_hot_r[c] && defer_now) begin
        sw_epoch_r[c] <= next_symbol;
      end
      if (ev_hot_r[c] && rearm_now) begin
        sw_gen_r[c]   <= i_gen;
        sw_epoch_r[c] <= next_symbol;
        sw_coh_r[c]   <= i_rearm_coh;
        sw_sync_r[c]  <= 1'b1;
      end
    end
    if (i_sym_valid && 32'(i_sym.ch) < NUM_CHANNELS) begin
      sw_gen_r[CH_BITS'(i_sym.ch)]   <= i_sym.gen;
      sw_epoch_r[CH_BITS'(i_sym.ch)] <= i_sym.epoch;
      sw_coh_r[CH_BITS'(i_sym.ch)]   <= i_sym.coh_ms;
      sw_sync_r[CH_BITS'(i_sym.ch)]  <= i_sym.sync;
    end
  end

  // Calibration intervals. The latest follows the sequencer's ports, including
  // an end set as the run ends, and each new S0 moves it to the older place.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_valid_r   <= '0;
      older_valid_r <= '0;
      cal_active_r  <= '0;
    end else begin
      cal_active_r <= i_cal_active;
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (i_cal_active[b]) begin
          cal_valid_r[b] <= 1'b1;
        end
        if (i_cal_active[b] && !cal_active_r[b]) begin
          older_valid_r[b] <= cal_valid_r[b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      cal_start_r[b] <= i_cal_start[b];
      cal_end_r[b]   <= i_cal_end[b];
      if (i_cal_active[b] && !cal_active_r[b]) begin
        older_start_r[b] <= cal_start_r[b];
        older_end_r[b]   <= cal_end_r[b];
      end
    end
  end

  // Coasting of the event band, judged on the latest interval that began
  // before the dump
  logic [NUM_BANDS-1:0] after_latest;
  logic [NUM_BANDS-1:0] in_latest;
  logic [NUM_BANDS-1:0] in_older;

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      after_latest[b] = cal_valid_r[b] && i_sample > cal_start_r[b];
      in_latest[b] = i_prev_sample < cal_end_r[b];
      in_older[b] = older_valid_r[b] && i_sample > older_start_r[b] &&
          i_prev_sample < older_end_r[b];
    end
  end

  always_comb begin
    o_coast = 1'b0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (BAND_W'(b) == i_band) begin
        o_coast = after_latest[b] ? in_latest[b] : in_older[b];
      end
    end
  end

  always_comb begin
    o_cal_epoch0 = i_cal_epoch0[0];
    for (int b = 1; b < NUM_BANDS; b++) begin
      if (BAND_W'(b) == i_band) begin
        o_cal_epoch0 = i_cal_epoch0[b];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic past_valid;

  // Every property here looks back past the edge after the reset
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(),
      .o_past_valid(past_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The registered one-hot names the channel of the event in hand from the
  // first take on
  logic [NUM_CHANNELS-1:0] ev_decoded;
  logic taken_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ev_decoded[c] = CH_BITS'(c) == i_ch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else if (i_take) begin
      taken_r <= 1'b1;
    end
  end

  a_event_hot :
  assert property (@(posedge i_clk) disable iff (!past_valid) taken_r |-> ev_hot_r == ev_decoded);

  // A switch that meets the release of its own channel is kept
  a_switch_pending :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      i_sym_valid && 32'(i_sym.ch) < NUM_CHANNELS |=> sw_pending_r[$past(
      CH_BITS'(i_sym.ch)
  )]);
`endif

endmodule
