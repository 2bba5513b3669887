// Channel snapshot of the scheduler command judge
//
// In the capture step we copy the command's channel row and band, and while
// the judgement runs we compare the snapshot with the channel as it is now.
// Rows are taken by a loop over the channels instead of by index, so that no
// read passes the end of the channel arrays, and a row past the build reads
// as an idle channel.
module jsh_sched_snapshot
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Channel state
    input ch_state_e              i_ch_state     [NUM_CH],
    input gen_t                   i_ch_gen       [NUM_CH],
    input ch_cfg_t                i_ch_cfg       [NUM_CH],
    input logic      [NUM_CH-1:0] i_ch_pend_valid,
    input block_t                 i_ch_pend_apply[NUM_CH],
    input block_t                 i_writer_block [NUM_BD],

    // Command
    input logic              i_capture,
    input ch_t               i_cmd_ch,
    input logic              i_start,
    input logic              i_update,
    input logic [BAND_W-1:0] i_start_band,

    // Snapshot, and the slot of the command's row as it is now
    output slot_idx_t              o_row_slot,
    output ch_t                    o_ch,
    output logic                   o_ch_bad,
    output logic      [BAND_W-1:0] o_band,
    output ch_state_e              o_state,
    output gen_t                   o_gen,
    output ch_mode_e               o_mode,
    output logic                   o_pend_valid,
    output block_t                 o_pend_apply,
    output block_t                 o_band_writer,
    output logic                   o_moved
);

  ch_t ch_r;
  logic [NUM_CH-1:0] ch_select_r;
  logic ch_bad_r;
  logic [BAND_W-1:0] band_r;
  ch_state_e ch_state_r;
  gen_t ch_gen_r;
  ch_mode_e ch_mode_r;
  logic pend_valid_r;
  block_t pend_apply_r;

  // Channel row of the command
  ch_state_e cmd_row_state;
  gen_t cmd_row_gen;
  ch_mode_e cmd_row_mode;
  logic [BAND_W-1:0] cmd_row_band;
  slot_idx_t cmd_row_slot;
  logic cmd_row_pend_valid;
  block_t cmd_row_pend_apply;

  always_comb begin
    cmd_row_state = CH_IDLE;
    cmd_row_gen = '0;
    cmd_row_mode = MODE_CLOSED;
    cmd_row_band = '0;
    cmd_row_slot = '0;
    cmd_row_pend_valid = 1'b0;
    cmd_row_pend_apply = '0;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      if (int'(i_cmd_ch) == channel) begin
        cmd_row_state = i_ch_state[channel];
        cmd_row_gen = i_ch_gen[channel];
        cmd_row_mode = i_ch_cfg[channel].mode;
        cmd_row_band = i_ch_cfg[channel].band;
        cmd_row_slot = i_ch_cfg[channel].slot;
        cmd_row_pend_valid = i_ch_pend_valid[channel];
        cmd_row_pend_apply = i_ch_pend_apply[channel];
      end
    end
  end

  assign o_row_slot = cmd_row_slot;

  // Channel and band snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_r <= '0;
      ch_select_r <= '0;
      ch_bad_r <= 1'b0;
      band_r <= '0;
      ch_state_r <= CH_IDLE;
      ch_gen_r <= '0;
      ch_mode_r <= MODE_CLOSED;
      pend_valid_r <= 1'b0;
      pend_apply_r <= '0;
    end else if (i_capture) begin
      ch_r <= i_cmd_ch;
      for (int channel = 0; channel < NUM_CH; channel++) begin
        ch_select_r[channel] <= int'(i_cmd_ch) == channel;
      end
      ch_bad_r <= int'(i_cmd_ch) >= NUM_CH;
      ch_state_r <= cmd_row_state;
      ch_gen_r <= cmd_row_gen;
      ch_mode_r <= cmd_row_mode;
      pend_valid_r <= cmd_row_pend_valid;
      pend_apply_r <= cmd_row_pend_apply;
      if (int'(i_cmd_ch) >= NUM_CH) begin
        band_r <= '0;
      end else if (i_start) begin
        band_r <= i_start_band;
      end else begin
        band_r <= cmd_row_band;
      end
    end
  end

  // The judged channel as it is now. Its generation and configuration change
  // only with an accepted start, which cannot happen during a judgement.
  ch_state_e live_state;
  logic live_pend_valid;
  block_t live_pend_apply;
  logic channel_moved;

  always_comb begin
    logic [1:0] state_bits;
    state_bits = '0;
    live_pend_valid = 1'b0;
    live_pend_apply = '0;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      state_bits = state_bits | ({2{ch_select_r[channel]}} & i_ch_state[channel]);
      live_pend_valid = live_pend_valid | (ch_select_r[channel] & i_ch_pend_valid[channel]);
      live_pend_apply = live_pend_apply |
          ({BLOCK_W{ch_select_r[channel]}} & i_ch_pend_apply[channel]);
    end
    live_state = ch_state_e'(state_bits);
    channel_moved = live_state != ch_state_r;
    if (i_update && live_pend_valid != pend_valid_r) begin
      channel_moved = 1'b1;
    end
    if (i_update && live_pend_valid && live_pend_apply != pend_apply_r) begin
      channel_moved = 1'b1;
    end
  end

  assign o_moved = channel_moved;

  // Writer block of the command band, taken the same way; a band past the
  // build reads zero
  always_comb begin
    o_band_writer = '0;
    for (int band = 0; band < NUM_BD; band++) begin
      if (int'(band_r) == band) begin
        o_band_writer = i_writer_block[band];
      end
    end
  end

  assign o_ch = ch_r;
  assign o_ch_bad = ch_bad_r;
  assign o_band = band_r;
  assign o_state = ch_state_r;
  assign o_gen = ch_gen_r;
  assign o_mode = ch_mode_r;
  assign o_pend_valid = pend_valid_r;
  assign o_pend_apply = pend_apply_r;

endmodule
