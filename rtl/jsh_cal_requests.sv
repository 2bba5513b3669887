// Scheduler requests of a calibration run
//
// We form the start or stop command of the current batch member and the
// admission and idle query over the run's channels. The run holds each
// request until the scheduler answers it.
module jsh_cal_requests
  import jsh_pkg::*;
#(
    parameter int BAND = 0
) (
    // Run settings
    input logic [          CH_W-1:0] i_base,
    input logic [               3:0] i_count,
    input logic [HALF_SPACING_W-1:0] i_half_spacing,

    // Command of the member
    input logic                                 i_cmd_pending,
    input logic                                 i_starting,
    input logic                                 i_aborted,
    input logic   [           3:0]              i_member,
    input block_t                               i_block,
    input logic   [SLOT_IDX_W-1:0]              i_batch_first,
    input logic   [CHIP_IDX_W-1:0]              i_chip,
    input logic   [   PHASE_W-1:0]              i_code_frac,
    input logic   [ NUM_SLOTS-1:0][PHASE_W-1:0] i_carr_frac,
    input logic   [ NUM_SLOTS-1:0][ FREQ_W-1:0] i_offsets,

    input logic i_query_pending,

    output logic       o_cmd_valid,
    output cal_cmd_t   o_cmd,
    output logic       o_query_valid,
    output cal_query_t o_query
);

  localparam logic [BAND_W-1:0] BAND_ID = BAND_W'(BAND);

  always_comb begin
    o_cmd_valid = i_cmd_pending;
    o_cmd = '0;
    o_cmd.ch = i_base + CH_W'(i_member);
    o_cmd.block = i_block;
    if (i_starting) begin
      o_cmd.op = OP_START;
      o_cmd.cfg.band = BAND_ID;
      o_cmd.cfg.slot = i_batch_first + SLOT_IDX_W'(i_member);
      o_cmd.cfg.profile = '0;
      o_cmd.cfg.mode = MODE_CAL;
      o_cmd.cfg.half_spacing = i_half_spacing;
      o_cmd.chip = i_chip;
      o_cmd.code_frac = i_code_frac;
      o_cmd.carr_frac = '0;
      o_cmd.doppler = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (int'(i_batch_first) + int'(i_member) == slot) begin
          o_cmd.carr_frac = i_carr_frac[slot];
          o_cmd.doppler   = i_offsets[slot];
        end
      end
      o_cmd.reason = STOP_NONE;
    end else begin
      o_cmd.op = OP_STOP;
      o_cmd.reason = i_aborted ? STOP_CAL_ABORT : STOP_CAL_DONE;
    end
  end

  always_comb begin
    o_query_valid = i_query_pending;
    o_query.band  = BAND_ID;
    o_query.count = CH_W'(i_count);
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      o_query.mask[channel] = channel >= int'(i_base) && channel < int'(i_base) + int'(i_count);
    end
  end

endmodule
