// Scheduler and channel register windows
//
// We decode the held request, give the judge its read data and hit, and keep
// the staging registers, MAX_LAG and UPDATE_DELAY, which take plain writes in
// the cycle the judge accepts the request. CMD_RESULT comes from the judge, and
// LOAD_KHZ and the rate registers from the admission arithmetic.
module jsh_sched_regs
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // The valid bit reaches us through i_req_accept
    /* verilator lint_off UNUSEDSIGNAL */
    input reg_req_t i_reg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_req_accept,
    input logic     i_any_admitted,

    // Decode of the held request
    output logic                  o_hit,
    output logic                  o_in_chan,
    output logic [REG_ADDR_W-1:0] o_offset,
    output logic [REG_DATA_W-1:0] o_read_data,

    // Channel window
    input ch_state_e    i_ch_state      [NUM_CH],
    input gen_t         i_ch_gen        [NUM_CH],
    input ch_cfg_t      i_ch_cfg        [NUM_CH],
    input block_t       i_ch_next_block [NUM_CH],
    input stop_reason_e i_ch_last_reason[NUM_CH],

    // Registers kept elsewhere
    input logic [REG_DATA_W-1:0] i_result,
    input logic [REG_DATA_W-1:0] i_load_khz,
    input logic [REG_DATA_W-1:0] i_band_khz[NUM_BD],
    input logic [REG_DATA_W-1:0] i_core_khz,

    // Lag samples for MAX_LAG
    input logic   i_lag_valid,
    input block_t i_lag,

    // Staging registers
    output ch_cfg_t                      o_staged_cfg,
    output block_t                       o_staged_block,
    output logic    [        FREQ_W-1:0] o_staged_doppler,
    output logic    [        FREQ_W-1:0] o_staged_code_corr,
    output logic    [    CHIP_IDX_W-1:0] o_staged_chip,
    output logic    [       PHASE_W-1:0] o_staged_code_frac,
    output logic    [       PHASE_W-1:0] o_staged_carr_frac,
    output logic    [UPDATE_DELAY_W-1:0] o_update_delay
);

  localparam int CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int SCHED_SPAN = int'(WIN_LOOP) - int'(WIN_SCHED);
  localparam int CHAN_SPAN = NUM_CH * int'(CHAN_STRIDE);
  localparam logic [UPDATE_DELAY_W-1:0] UPDATE_DELAY_RESET = 4'd2;

  // Stored registers
  ch_cfg_t staged_cfg_r;
  block_t staged_block_r;
  logic [FREQ_W-1:0] staged_doppler_r;
  logic [FREQ_W-1:0] staged_code_corr_r;
  logic [CHIP_IDX_W-1:0] staged_chip_r;
  logic [PHASE_W-1:0] staged_code_frac_r;
  logic [PHASE_W-1:0] staged_carr_frac_r;
  logic [REG_DATA_W-1:0] max_lag_r;
  logic lag_valid_r;
  block_t lag_r;
  logic [UPDATE_DELAY_W-1:0] update_delay_r;

  // Address decode
  logic in_sched;
  logic in_chan;
  logic [REG_ADDR_W-1:0] offset;
  logic [REG_ADDR_W-1:0] chan_rel;
  logic [CH_IDX_W-1:0] chan_index;
  logic [4:0] chan_offset;
  logic aligned;

  always_comb begin
    offset = i_reg_req.addr - WIN_SCHED;
    chan_rel = i_reg_req.addr - WIN_CHAN;
    in_sched = i_reg_req.addr >= WIN_SCHED && int'(offset) < SCHED_SPAN;
    in_chan = i_reg_req.addr >= WIN_CHAN && int'(chan_rel) < CHAN_SPAN;
    chan_index = chan_rel[CH_IDX_W+4:5];
    chan_offset = chan_rel[4:0];
    aligned = i_reg_req.addr[1:0] == 2'b00;
  end

  function automatic logic [REG_DATA_W-1:0] cfg_word(input ch_cfg_t cfg);
    return {cfg.half_spacing, 2'b00, cfg.mode, 2'b00, cfg.profile, cfg.slot, 3'b000, cfg.band};
  endfunction

  // Unnamed fields of CMD_CFG are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ch_cfg_t cfg_from_word(input logic [REG_DATA_W-1:0] word);
    ch_cfg_t cfg;
    cfg.band = word[0];
    cfg.slot = word[7:4];
    cfg.profile = word[9:8];
    cfg.mode = ch_mode_e'(word[13:12]);
    cfg.half_spacing = word[31:16];
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row of the channel window. We take it by a loop over the channels instead
  // of by index, so that no read passes the end of the channel arrays, and a
  // row past the build reads as an idle channel.
  ch_state_e row_state;
  stop_reason_e row_last_reason;
  gen_t row_gen;
  ch_cfg_t row_cfg;
  block_t row_next_block;

  always_comb begin
    row_state = CH_IDLE;
    row_last_reason = STOP_NONE;
    row_gen = '0;
    row_cfg = '0;
    row_next_block = '0;
    for (int channel = 0; channel < NUM_CH; channel++) begin
      if (int'(chan_index) == channel) begin
        row_state = i_ch_state[channel];
        row_last_reason = i_ch_last_reason[channel];
        row_gen = i_ch_gen[channel];
        row_cfg = i_ch_cfg[channel];
        row_next_block = i_ch_next_block[channel];
      end
    end
  end

  // Active channels
  logic [NUM_CH-1:0] active_vector;
  logic [63:0] active_wide;

  always_comb begin
    for (int channel = 0; channel < NUM_CH; channel++) begin
      active_vector[channel] = i_ch_state[channel] == CH_ACTIVE;
    end
    active_wide = 64'(active_vector);
  end

  // Read decode. Every readable register is also writable, so the hit serves
  // both directions.
  logic hit;
  logic [REG_DATA_W-1:0] read_data;

  always_comb begin
    hit = 1'b1;
    read_data = '0;
    if (aligned && in_sched) begin
      case (offset)
        REG_CMD: ;
        REG_CMD_RESULT: read_data = i_result;
        REG_CMD_CFG: read_data = cfg_word(staged_cfg_r);
        REG_CMD_BLOCK_LO: read_data = staged_block_r[31:0];
        REG_CMD_BLOCK_HI: read_data = 32'(staged_block_r[BLOCK_W-1:32]);
        REG_CMD_DOPPLER: read_data = staged_doppler_r;
        REG_CMD_CODE_CORR: read_data = staged_code_corr_r;
        REG_CMD_CODE_CHIP: read_data = 32'(staged_chip_r);
        REG_CMD_CODE_FRAC: read_data = staged_code_frac_r;
        REG_CMD_CARR_FRAC: read_data = staged_carr_frac_r;
        REG_ACTIVE_LO: read_data = active_wide[31:0];
        REG_ACTIVE_HI: read_data = active_wide[63:32];
        REG_LOAD_KHZ: read_data = i_load_khz;
        REG_MAX_LAG: read_data = max_lag_r;
        REG_BAND_KHZ0: read_data = i_band_khz[0];
        REG_BAND_KHZ1: begin
          if (NUM_BD > 1) begin
            read_data = i_band_khz[NUM_BD-1];
          end else begin
            hit = 1'b0;
          end
        end
        REG_CORE_KHZ: read_data = i_core_khz;
        REG_UPDATE_DELAY: read_data = 32'(update_delay_r);
        default: hit = 1'b0;
      endcase
    end else if (aligned && in_chan) begin
      case (REG_ADDR_W'(chan_offset))
        REG_CH_STATE: begin
          read_data[1:0]  = row_state;
          read_data[7:4]  = row_last_reason;
          read_data[15:8] = row_gen;
        end
        REG_CH_CFG: read_data = cfg_word(row_cfg);
        REG_CH_BLOCK_LO: read_data = row_next_block[31:0];
        REG_CH_BLOCK_HI: read_data = 32'(row_next_block[BLOCK_W-1:32]);
        default: hit = 1'b0;
      endcase
    end else begin
      hit = 1'b0;
    end
  end

  // Plain writes. CMD and the rate registers fall through to the judge, and
  // the channel window is read-only.
  logic plain_write;
  assign plain_write = i_req_accept && i_reg_req.write && hit && !in_chan;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_cfg_r <= '0;
      staged_block_r <= '0;
      staged_doppler_r <= '0;
      staged_code_corr_r <= '0;
      staged_chip_r <= '0;
      staged_code_frac_r <= '0;
      staged_carr_frac_r <= '0;
      max_lag_r <= '0;
      lag_valid_r <= 1'b0;
      lag_r <= '0;
      update_delay_r <= UPDATE_DELAY_RESET;
    end else begin
      // Lag samples are registered first because the scheduler picks the
      // larger of two lags just ahead of this port. A write of MAX_LAG in the
      // cycle a registered sample is taken wins.
      lag_valid_r <= i_lag_valid;
      if (i_lag_valid) begin
        lag_r <= i_lag;
      end
      if (lag_valid_r) begin
        if (|lag_r[BLOCK_W-1:32]) begin
          max_lag_r <= '1;
        end else if (lag_r[31:0] > max_lag_r) begin
          max_lag_r <= lag_r[31:0];
        end
      end

      if (plain_write) begin
        case (offset)
          REG_CMD_CFG: staged_cfg_r <= cfg_from_word(i_reg_req.wdata);
          REG_CMD_BLOCK_LO: staged_block_r[31:0] <= i_reg_req.wdata;
          REG_CMD_BLOCK_HI: staged_block_r[BLOCK_W-1:32] <= i_reg_req.wdata[BLOCK_W-33:0];
          REG_CMD_DOPPLER: staged_doppler_r <= i_reg_req.wdata;
          REG_CMD_CODE_CORR: staged_code_corr_r <= i_reg_req.wdata;
          REG_CMD_CODE_CHIP: staged_chip_r <= i_reg_req.wdata[CHIP_IDX_W-1:0];
          REG_CMD_CODE_FRAC: staged_code_frac_r <= i_reg_req.wdata;
          REG_CMD_CARR_FRAC: staged_carr_frac_r <= i_reg_req.wdata;
          REG_MAX_LAG: max_lag_r <= i_reg_req.wdata;
          REG_UPDATE_DELAY: begin
            if (!i_any_admitted) begin
              update_delay_r <= i_reg_req.wdata[UPDATE_DELAY_W-1:0];
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign o_hit = hit;
  assign o_in_chan = in_chan;
  assign o_offset = offset;
  assign o_read_data = read_data;
  assign o_staged_cfg = staged_cfg_r;
  assign o_staged_block = staged_block_r;
  assign o_staged_doppler = staged_doppler_r;
  assign o_staged_code_corr = staged_code_corr_r;
  assign o_staged_chip = staged_chip_r;
  assign o_staged_code_frac = staged_code_frac_r;
  assign o_staged_carr_frac = staged_carr_frac_r;
  assign o_update_delay = update_delay_r;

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

  property p_windows_disjoint;
    @(posedge i_clk) disable iff (!reset_done) !(in_sched && in_chan);
  endproperty
  a_windows_disjoint :
  assert property (p_windows_disjoint);

  // UPDATE_DELAY moves only by a write while no channel is admitted
  property p_update_delay_locked;
    @(posedge i_clk) disable iff (!past_valid) update_delay_r != $past(
        update_delay_r
    ) |-> $past(
        plain_write && offset == REG_UPDATE_DELAY && !i_any_admitted
    );
  endproperty
  a_update_delay_locked :
  assert property (p_update_delay_locked);
`endif

endmodule
