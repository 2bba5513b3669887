// Command fields and start assembly of the scheduler command judge
//
// The fields of a command come from the staging registers, or from the
// calibration sequencer's own copy, which it holds until the answer. From them
// we form the word request to the NCO bank, and for an accepted start the
// lane context, with the code register state of the start chip, and the
// start event.
module jsh_sched_start
  import jsh_pkg::*;
(
    input logic i_clk,

    // Staged fields and the sequencer's command
    input logic                      i_src_cal,
    // Only the fields of a start or update are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_cmd_t                  i_cal_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input ch_cfg_t                   i_staged_cfg,
    input block_t                    i_staged_block,
    input logic     [    FREQ_W-1:0] i_staged_doppler,
    input logic     [    FREQ_W-1:0] i_staged_code_corr,
    input logic     [CHIP_IDX_W-1:0] i_staged_chip,
    input logic     [   PHASE_W-1:0] i_staged_code_frac,
    input logic     [   PHASE_W-1:0] i_staged_carr_frac,

    output ch_cfg_t                  o_cfg,
    output block_t                   o_block,
    output logic    [CHIP_IDX_W-1:0] o_chip,

    // Judged channel and steps
    input logic                    i_start,
    input logic                    i_wreq,
    input logic                    i_ctx,
    input logic                    i_event,
    input word_src_e               i_word_src,
    input ch_t                     i_ch,
    input gen_t                    i_gen,
    input gen_t                    i_new_gen,
    input logic       [BAND_W-1:0] i_band,
    input slot_idx_t               i_row_slot,
    input nco_words_t              i_words,

    output logic      o_wreq_valid,
    output word_req_t o_wreq,
    output logic      o_start_ctx_valid,
    output ch_t       o_start_ctx_ch,
    output ch_ctx_t   o_start_ctx,
    output logic      o_start_ev_valid,
    output event_t    o_start_ev
);

  logic [ FREQ_W-1:0] cmd_doppler;
  logic [ FREQ_W-1:0] cmd_code_corr;
  logic [PHASE_W-1:0] cmd_code_frac;
  logic [PHASE_W-1:0] cmd_carr_frac;
  logic [ LFSR_W-1:0] rom_lfsr_p;
  logic [ LFSR_W-1:0] rom_lfsr_n;

  assign o_cfg = i_src_cal ? i_cal_cmd.cfg : i_staged_cfg;
  assign o_block = i_src_cal ? i_cal_cmd.block : i_staged_block;
  assign cmd_doppler = i_src_cal ? i_cal_cmd.doppler : i_staged_doppler;
  assign cmd_code_corr = i_src_cal ? '0 : i_staged_code_corr;
  assign o_chip = i_src_cal ? i_cal_cmd.chip : i_staged_chip;
  assign cmd_code_frac = i_src_cal ? i_cal_cmd.code_frac : i_staged_code_frac;
  assign cmd_carr_frac = i_src_cal ? i_cal_cmd.carr_frac : i_staged_carr_frac;

  // Code register state for the staged chip index
  jsh_code_state_rom u_code_state_rom (
      .i_clk   (i_clk),
      .i_chip  (o_chip),
      .o_lfsr_p(rom_lfsr_p),
      .o_lfsr_n(rom_lfsr_n)
  );

  // Word request
  always_comb begin
    o_wreq_valid = i_wreq;
    o_wreq = '0;
    o_wreq.src = i_word_src;
    o_wreq.upd.ch = i_ch;
    o_wreq.upd.gen = i_start ? i_new_gen : i_gen;
    o_wreq.upd.band = i_band;
    o_wreq.upd.slot = i_start ? o_cfg.slot : i_row_slot;
    o_wreq.upd.doppler = cmd_doppler;
    o_wreq.upd.code_corr = cmd_code_corr;
    o_wreq.upd.apply_block = o_block;
    o_wreq.upd.stop = 1'b0;
  end

  // Start context and start event
  start_payload_t start_payload;

  always_comb begin
    o_start_ctx_valid = i_ctx;
    o_start_ctx_ch = i_ch;
    o_start_ctx = '0;
    o_start_ctx.cfg = o_cfg;
    o_start_ctx.gen = i_new_gen;
    o_start_ctx.nco.carr_cycles = '0;
    o_start_ctx.nco.carr_frac = cmd_carr_frac;
    o_start_ctx.nco.epoch = '0;
    o_start_ctx.nco.chip = o_chip;
    o_start_ctx.nco.code_frac = cmd_code_frac;
    o_start_ctx.nco.lfsr_p = rom_lfsr_p;
    o_start_ctx.nco.lfsr_n = rom_lfsr_n;
    o_start_ctx.words = i_words;
    o_start_ctx.acc = '0;

    start_payload.doppler = cmd_doppler;
    start_payload.code_corr = cmd_code_corr;
    start_payload.words = i_words;
    start_payload.half_spacing = o_cfg.half_spacing;

    o_start_ev_valid = i_event;
    o_start_ev = '0;
    o_start_ev.kind = EV_START;
    o_start_ev.ch = i_ch;
    o_start_ev.gen = i_new_gen;
    o_start_ev.band = o_cfg.band;
    o_start_ev.slot = o_cfg.slot;
    o_start_ev.mode = o_cfg.mode;
    o_start_ev.profile = o_cfg.profile;
    o_start_ev.reason = STOP_NONE;
    o_start_ev.sample = {o_block, BLOCK_SHIFT'(0)};
    o_start_ev.apply_block = o_block;
    o_start_ev.payload = PAYLOAD_W'(start_payload);
  end

endmodule
