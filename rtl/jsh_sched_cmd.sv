// Scheduler command judge
//
// A write of CMD, BAND_KHZx or CORE_KHZ is judged over a few pipelined steps
// (argument checks, admission arithmetic, lateness against the writer block) on
// a snapshot of the channel. In the deciding step we compare the snapshot with
// the channel as it is in that cycle, and if the channel has moved meanwhile we
// take a new snapshot and judge again. An accepted start then fetches its words,
// writes the context and sends the start event, and an update fetches the words
// that become the pending update. The register response is held until the
// command is complete, so one command is in flight at a time.
module jsh_sched_cmd
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS,
    parameter int NUM_LN = NUM_LANES,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Channel state
    input ch_state_e                 i_ch_state      [NUM_CH],
    input gen_t                      i_ch_gen        [NUM_CH],
    input ch_cfg_t                   i_ch_cfg        [NUM_CH],
    input block_t                    i_ch_next_block [NUM_CH],
    input stop_reason_e              i_ch_last_reason[NUM_CH],
    input logic         [NUM_CH-1:0] i_ch_pend_valid,
    input block_t                    i_ch_pend_apply [NUM_CH],
    input block_t                    i_writer_block  [NUM_BD],
    input logic         [       5:0] i_band_count    [NUM_BD],
    input logic                      i_any_admitted,

    // Lag samples for MAX_LAG
    input logic   i_lag_valid,
    input block_t i_lag,

    // Command actions
    output logic    o_accept_valid,
    output ch_t     o_accept_ch,
    output ch_cfg_t o_accept_cfg,
    output gen_t    o_accept_gen,
    output block_t  o_accept_block,
    output logic    o_stop_valid,
    output ch_t     o_stop_ch,
    output block_t  o_stop_block,
    output logic    o_pend_clear_valid,
    output logic    o_hold_valid,
    output ch_t     o_hold_ch,
    output logic    o_start_ctx_valid,
    output ch_t     o_start_ctx_ch,
    output ch_ctx_t o_start_ctx,
    input  logic    i_start_ctx_ready,
    output logic    o_start_ev_valid,
    output event_t  o_start_ev,
    input  logic    i_start_ev_taken,
    input  logic    i_start_ev_done,

    // Reason of an accepted stop
    output stop_reason_e o_stop_reason,

    // NCO bank
    output logic      o_wreq_valid,
    output word_req_t o_wreq,
    input  logic      i_wreq_ready,
    input  logic      i_wrsp_valid,
    // Only the source, channel and words of a response are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_rsp_t i_wrsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Calibration sequencer commands, held until answered
    input  logic        i_cal_cmd_valid,
    input  cal_cmd_t    i_cal_cmd,
    output logic        o_cal_cmd_done,
    output cmd_result_e o_cal_cmd_result,

    // Calibration admission query, held until answered
    input  logic              i_query_valid,
    input  logic [BAND_W-1:0] i_query_band,
    input  logic [  CH_W-1:0] i_query_count,
    output logic              o_query_done,
    output logic              o_query_admit,

    output logic [UPDATE_DELAY_W-1:0] o_update_delay,
    output logic                      o_irq_cmd_refused
);

  localparam int MAX_SLOT = NUM_SLOTS - 1;
  localparam int MAX_CHIP = CODE_LEN - 1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_CAPTURE,
    S_ADM_A,
    S_ADM_B,
    S_ADM_C,
    S_DECIDE,
    S_WREQ,
    S_WORDS,
    S_CTX,
    S_EVENT,
    S_EVENT_WAIT,
    S_RESPOND
  } state_e;

  typedef enum logic [2:0] {
    K_START,
    K_STOP,
    K_UPDATE,
    K_BAD_OP,
    K_BAND,
    K_CORE
  } kind_e;

  // Request tracking
  state_e state_r;
  logic busy_r;
  logic accept_req;
  logic accept_cal;
  logic src_cal_r;
  word_src_e word_src;
  reg_rsp_t rsp_r;
  logic [REG_DATA_W-1:0] result_r;

  // Decode and staged command
  logic reg_hit;
  logic in_chan;
  logic [REG_ADDR_W-1:0] offset;
  logic [REG_DATA_W-1:0] read_data;
  ch_cfg_t staged_cfg;
  block_t staged_block;
  logic [FREQ_W-1:0] staged_doppler;
  logic [FREQ_W-1:0] staged_code_corr;
  logic [CHIP_IDX_W-1:0] staged_chip;
  logic [PHASE_W-1:0] staged_code_frac;
  logic [PHASE_W-1:0] staged_carr_frac;

  // Command under judgement
  kind_e kind_r;
  cmd_op_e op_r;
  ch_t cmd_ch_r;
  ch_t ch;
  logic ch_bad;
  logic [BAND_W-1:0] judged_band;
  ch_state_e ch_state;
  gen_t ch_gen;
  ch_mode_e ch_mode;
  logic pend_valid;
  block_t pend_apply;
  block_t band_writer;
  slot_idx_t row_slot;
  logic channel_moved;
  logic rejudge;
  logic deciding;
  block_t writer_r;
  logic [REG_DATA_W-1:0] new_value_r;
  logic [BAND_W-1:0] reg_band_r;
  logic bad_arg_r;

  // Admission and lateness
  logic over;
  logic rate_commit;
  logic [REG_DATA_W-1:0] load_khz;
  logic [REG_DATA_W-1:0] band_khz[NUM_BD];
  logic [REG_DATA_W-1:0] core_khz;
  logic [BLOCK_W:0] late_sum_r;
  logic start_late_r;
  logic block_late_r;
  logic pend_settled_r;

  cmd_result_e result_code_r;
  logic refused_write_r;

  // Start assembly
  nco_words_t words_r;
  gen_t new_gen_r;
  ch_cfg_t cmd_cfg;
  block_t cmd_block;
  logic [CHIP_IDX_W-1:0] cmd_chip;

  // Held request accepted once; the unit answers one pulse later at the
  // earliest and samples a new request only after that pulse.
  assign accept_cal = i_cal_cmd_valid && !busy_r && state_r == S_IDLE;
  assign accept_req = i_reg_req.valid && !busy_r && state_r == S_IDLE && !accept_cal;

  // Register windows
  jsh_sched_regs #(
      .NUM_CH(NUM_CH),
      .NUM_BD(NUM_BD)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (i_reg_req),
      .i_req_accept      (accept_req),
      .i_any_admitted    (i_any_admitted),
      .o_hit             (reg_hit),
      .o_in_chan         (in_chan),
      .o_offset          (offset),
      .o_read_data       (read_data),
      .i_ch_state        (i_ch_state),
      .i_ch_gen          (i_ch_gen),
      .i_ch_cfg          (i_ch_cfg),
      .i_ch_next_block   (i_ch_next_block),
      .i_ch_last_reason  (i_ch_last_reason),
      .i_result          (result_r),
      .i_load_khz        (load_khz),
      .i_band_khz        (band_khz),
      .i_core_khz        (core_khz),
      .i_lag_valid       (i_lag_valid),
      .i_lag             (i_lag),
      .o_staged_cfg      (staged_cfg),
      .o_staged_block    (staged_block),
      .o_staged_doppler  (staged_doppler),
      .o_staged_code_corr(staged_code_corr),
      .o_staged_chip     (staged_chip),
      .o_staged_code_frac(staged_code_frac),
      .o_staged_carr_frac(staged_carr_frac),
      .o_update_delay    (o_update_delay)
  );

  // Command fields, word request, start context and start event
  jsh_sched_start u_start (
      .i_clk             (i_clk),
      .i_src_cal         (src_cal_r),
      .i_cal_cmd         (i_cal_cmd),
      .i_staged_cfg      (staged_cfg),
      .i_staged_block    (staged_block),
      .i_staged_doppler  (staged_doppler),
      .i_staged_code_corr(staged_code_corr),
      .i_staged_chip     (staged_chip),
      .i_staged_code_frac(staged_code_frac),
      .i_staged_carr_frac(staged_carr_frac),
      .o_cfg             (cmd_cfg),
      .o_block           (cmd_block),
      .o_chip            (cmd_chip),
      .i_start           (kind_r == K_START),
      .i_wreq            (state_r == S_WREQ),
      .i_ctx             (state_r == S_CTX),
      .i_event           (state_r == S_EVENT),
      .i_word_src        (word_src),
      .i_ch              (ch),
      .i_gen             (ch_gen),
      .i_new_gen         (new_gen_r),
      .i_band            (judged_band),
      .i_row_slot        (row_slot),
      .i_words           (words_r),
      .o_wreq_valid      (o_wreq_valid),
      .o_wreq            (o_wreq),
      .o_start_ctx_valid (o_start_ctx_valid),
      .o_start_ctx_ch    (o_start_ctx_ch),
      .o_start_ctx       (o_start_ctx),
      .o_start_ev_valid  (o_start_ev_valid),
      .o_start_ev        (o_start_ev)
  );

  // Channel snapshot

  jsh_sched_snapshot #(
      .NUM_CH(NUM_CH),
      .NUM_BD(NUM_BD)
  ) u_snapshot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ch_state     (i_ch_state),
      .i_ch_gen       (i_ch_gen),
      .i_ch_cfg       (i_ch_cfg),
      .i_ch_pend_valid(i_ch_pend_valid),
      .i_ch_pend_apply(i_ch_pend_apply),
      .i_writer_block (i_writer_block),
      .i_capture      (state_r == S_CAPTURE),
      .i_cmd_ch       (cmd_ch_r),
      .i_start        (kind_r == K_START),
      .i_update       (kind_r == K_UPDATE),
      .i_start_band   (cmd_cfg.band),
      .o_row_slot     (row_slot),
      .o_ch           (ch),
      .o_ch_bad       (ch_bad),
      .o_band         (judged_band),
      .o_state        (ch_state),
      .o_gen          (ch_gen),
      .o_mode         (ch_mode),
      .o_pend_valid   (pend_valid),
      .o_pend_apply   (pend_apply),
      .o_band_writer  (band_writer),
      .o_moved        (channel_moved)
  );

  // Admission arithmetic
  assign rate_commit = state_r == S_DECIDE && (kind_r == K_BAND || kind_r == K_CORE) && !over;

  jsh_sched_admit #(
      .NUM_LN(NUM_LN),
      .NUM_BD(NUM_BD)
  ) u_admit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_band_count (i_band_count),
      .i_capture    (state_r == S_CAPTURE),
      .i_adm_a      (state_r == S_ADM_A),
      .i_adm_b      (state_r == S_ADM_B),
      .i_adm_c      (state_r == S_ADM_C),
      .i_is_start   (kind_r == K_START),
      .i_is_band    (kind_r == K_BAND),
      .i_is_core    (kind_r == K_CORE),
      .i_band       (judged_band),
      .i_reg_band   (reg_band_r),
      .i_new_value  (new_value_r),
      .i_commit     (rate_commit),
      .i_query_valid(i_query_valid),
      .i_query_band (i_query_band),
      .i_query_count(i_query_count),
      .o_query_done (o_query_done),
      .o_query_admit(o_query_admit),
      .o_over       (over),
      .o_load_khz   (load_khz),
      .o_band_khz   (band_khz),
      .o_core_khz   (core_khz)
  );

  // Judgement steps
  logic [BLOCK_W-1:0] guard_blocks;
  assign guard_blocks = BLOCK_W'(LAG_GUARD_BLOCKS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      busy_r <= 1'b0;
      src_cal_r <= 1'b0;
      rsp_r <= '0;
      result_r <= '0;
      kind_r <= K_BAD_OP;
      op_r <= OP_NONE;
      cmd_ch_r <= '0;
      writer_r <= '0;
      new_value_r <= '0;
      reg_band_r <= '0;
      bad_arg_r <= 1'b0;
      late_sum_r <= '0;
      start_late_r <= 1'b0;
      block_late_r <= 1'b0;
      pend_settled_r <= 1'b0;
      result_code_r <= CMD_OK;
      refused_write_r <= 1'b0;
      words_r <= '0;
      new_gen_r <= '0;
      o_hold_valid <= 1'b0;
      o_hold_ch <= '0;
      o_irq_cmd_refused <= 1'b0;
    end else begin
      rsp_r <= '0;
      o_irq_cmd_refused <= 1'b0;
      if (rsp_r.valid) begin
        busy_r <= 1'b0;
      end

      case (state_r)
        S_IDLE: begin
          if (accept_cal) begin
            src_cal_r <= 1'b1;
            state_r <= S_CAPTURE;
            op_r <= i_cal_cmd.op;
            cmd_ch_r <= i_cal_cmd.ch;
            case (i_cal_cmd.op)
              OP_START: kind_r <= K_START;
              OP_STOP:  kind_r <= K_STOP;
              default:  kind_r <= K_BAD_OP;
            endcase
          end
          if (accept_req) begin
            src_cal_r <= 1'b0;
            busy_r <= 1'b1;
            if (!i_reg_req.write) begin
              rsp_r.valid <= 1'b1;
              rsp_r.error <= !reg_hit;
              rsp_r.rdata <= reg_hit ? read_data : '0;
            end else if (!reg_hit) begin
              rsp_r.valid <= 1'b1;
              rsp_r.error <= 1'b1;
            end else if (in_chan) begin
              // Channel window is read-only; writes are ignored
              rsp_r.valid <= 1'b1;
            end else begin
              case (offset)
                REG_CMD: begin
                  state_r <= S_CAPTURE;
                  op_r <= cmd_op_e'(i_reg_req.wdata[3:0]);
                  cmd_ch_r <= i_reg_req.wdata[13:8];
                  case (cmd_op_e'(i_reg_req.wdata[3:0]))
                    OP_START:  kind_r <= K_START;
                    OP_STOP:   kind_r <= K_STOP;
                    OP_UPDATE: kind_r <= K_UPDATE;
                    default:   kind_r <= K_BAD_OP;
                  endcase
                end
                REG_BAND_KHZ0, REG_BAND_KHZ1: begin
                  state_r <= S_CAPTURE;
                  kind_r <= K_BAND;
                  new_value_r <= i_reg_req.wdata;
                  reg_band_r <= offset == REG_BAND_KHZ1;
                end
                REG_CORE_KHZ: begin
                  state_r <= S_CAPTURE;
                  kind_r <= K_CORE;
                  new_value_r <= i_reg_req.wdata;
                end
                REG_UPDATE_DELAY: begin
                  rsp_r.valid <= 1'b1;
                  if (i_any_admitted) begin
                    rsp_r.refused <= 1'b1;
                    rsp_r.rdata   <= 32'(CMD_WRITE_LOCKED);
                  end
                end
                default: rsp_r.valid <= 1'b1;
              endcase
            end
          end
        end

        // Channel and band snapshot
        S_CAPTURE: begin
          state_r <= S_ADM_A;
          if ((kind_r == K_STOP || kind_r == K_UPDATE) && int'(cmd_ch_r) < NUM_CH) begin
            o_hold_valid <= 1'b1;
            o_hold_ch <= cmd_ch_r;
          end
        end

        // Lateness sums, argument checks
        S_ADM_A: begin
          state_r <= S_ADM_B;
          writer_r <= band_writer;
          late_sum_r <= {1'b0, cmd_block} + {1'b0, guard_blocks};
          case (kind_r)
            K_START:
            bad_arg_r <= ch_bad || int'(cmd_cfg.band) >= NUM_BD ||
                int'(cmd_cfg.slot) > MAX_SLOT || cmd_cfg.mode > MODE_CAL ||
                int'(cmd_chip) > MAX_CHIP;
            K_STOP: bad_arg_r <= ch_bad;
            K_UPDATE: bad_arg_r <= ch_bad || (ch_state == CH_ACTIVE && ch_mode == MODE_CLOSED);
            default: bad_arg_r <= 1'b1;
          endcase
        end

        // Lateness compares
        S_ADM_B: begin
          state_r <= S_ADM_C;
          start_late_r <= late_sum_r < {1'b0, writer_r};
          block_late_r <= cmd_block < writer_r;
          pend_settled_r <= pend_valid && pend_apply < writer_r;
        end

        S_ADM_C: state_r <= S_DECIDE;

        // Result in the order of the result table. A channel that moved since
        // the snapshot is judged again from a new one.
        S_DECIDE: begin
          cmd_result_e code;
          code = CMD_OK;
          case (kind_r)
            K_START: begin
              if (bad_arg_r) code = CMD_BAD_ARG;
              else if (over) code = CMD_CONFIG_REJECTED;
              else if (start_late_r) code = CMD_START_LATE;
              else if (ch_state != CH_IDLE) code = CMD_BUSY;
            end
            K_STOP: begin
              if (bad_arg_r) code = CMD_BAD_ARG;
              else if (block_late_r) code = CMD_STOP_LATE;
              else if (ch_state != CH_ACTIVE) code = CMD_NOT_ACTIVE;
            end
            K_UPDATE: begin
              if (bad_arg_r) code = CMD_BAD_ARG;
              else if (pend_settled_r) code = CMD_BUSY;
              else if (block_late_r) code = CMD_UPDATE_LATE;
              else if (ch_state != CH_ACTIVE) code = CMD_NOT_ACTIVE;
            end
            K_BAND, K_CORE: begin
              if (over) code = CMD_CONFIG_REJECTED;
            end
            default: code = CMD_BAD_ARG;
          endcase
          result_code_r <= code;
          new_gen_r <= ch_gen + 1'b1;

          if (rejudge) begin
            state_r <= S_CAPTURE;
          end else if (kind_r == K_BAND || kind_r == K_CORE) begin
            state_r <= S_RESPOND;
            refused_write_r <= code != CMD_OK;
          end else begin
            refused_write_r <= 1'b0;
            if (!src_cal_r) begin
              result_r <= '0;
              result_r[3:0] <= code;
              result_r[7:4] <= op_r;
              result_r[13:8] <= cmd_ch_r;
              result_r[23:16] <= (code == CMD_OK && kind_r == K_START) ? ch_gen + 1'b1 : ch_gen;
            end
            if (code == CMD_OK && (kind_r == K_START || kind_r == K_UPDATE)) begin
              state_r <= S_WREQ;
            end else begin
              state_r <= S_RESPOND;
            end
          end
        end

        S_WREQ: begin
          if (i_wreq_ready) begin
            state_r <= S_WORDS;
          end
        end

        // Words from the NCO bank; an update is stored by the scheduler as
        // the pending update in the cycle after this one
        S_WORDS: begin
          if (i_wrsp_valid && i_wrsp.ch == ch && i_wrsp.src == word_src) begin
            words_r <= i_wrsp.words;
            state_r <= (kind_r == K_START) ? S_CTX : S_RESPOND;
          end
        end

        S_CTX: begin
          if (i_start_ctx_ready) begin
            state_r <= S_EVENT;
          end
        end

        S_EVENT: begin
          if (i_start_ev_taken) begin
            state_r <= S_EVENT_WAIT;
          end
        end

        S_EVENT_WAIT: begin
          if (i_start_ev_done) begin
            state_r <= S_RESPOND;
          end
        end

        S_RESPOND: begin
          state_r <= S_IDLE;
          rsp_r.valid <= !src_cal_r;
          o_hold_valid <= 1'b0;
          if (kind_r == K_BAND || kind_r == K_CORE) begin
            rsp_r.refused <= refused_write_r;
            rsp_r.rdata   <= refused_write_r ? 32'(result_code_r) : '0;
          end else begin
            o_irq_cmd_refused <= result_code_r != CMD_OK && !src_cal_r;
          end
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  assign o_reg_rsp = rsp_r;

  // Actions towards the channel state
  assign rejudge = (kind_r == K_START || kind_r == K_STOP || kind_r == K_UPDATE) && channel_moved;
  assign deciding = state_r == S_DECIDE && !rejudge;

  assign o_accept_valid = deciding && kind_r == K_START && !bad_arg_r &&
      !over && !start_late_r && ch_state == CH_IDLE;
  assign o_accept_ch = ch;
  assign o_accept_cfg = cmd_cfg;
  assign o_accept_gen = ch_gen + 1'b1;
  assign o_accept_block = cmd_block;

  assign o_stop_valid = deciding && kind_r == K_STOP && !bad_arg_r &&
      !block_late_r && ch_state == CH_ACTIVE;
  assign o_stop_ch = ch;
  assign o_stop_block = cmd_block;
  assign o_stop_reason = src_cal_r ? i_cal_cmd.reason : STOP_HOST;

  // A sequencer command is answered in its response step, without a register response
  assign o_cal_cmd_done = state_r == S_RESPOND && src_cal_r;
  assign o_cal_cmd_result = result_code_r;

  // A host update clears the pending one when it is judged; the new words
  // land later, and the hold keeps the channel off the lanes meanwhile.
  assign o_pend_clear_valid = deciding && kind_r == K_UPDATE && !bad_arg_r &&
      !pend_settled_r && !block_late_r && ch_state == CH_ACTIVE;

  // Word request. A start of the calibration sequencer asks for its words
  // without code aiding, because its Doppler is the test signal's carrier offset.
  assign word_src = (kind_r != K_START) ? WSRC_HOST : src_cal_r ? WSRC_CAL : WSRC_START;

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

  property p_rsp_has_request;
    @(posedge i_clk) disable iff (!reset_done) rsp_r.valid |-> i_reg_req.valid;
  endproperty
  a_rsp_has_request :
  assert property (p_rsp_has_request);

  // Valid drops for a cycle after each response, or a held request looks new
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  property p_wreq_held;
    @(posedge i_clk) disable iff (!past_valid) o_wreq_valid && !i_wreq_ready |=> o_wreq_valid && $stable(
        o_wreq
    );
  endproperty
  a_wreq_held :
  assert property (p_wreq_held);

  property p_one_command_action;
    @(posedge i_clk) disable iff (!reset_done) $onehot0(
        {o_accept_valid, o_stop_valid, o_pend_clear_valid}
    );
  endproperty
  a_one_command_action :
  assert property (p_one_command_action);

  property p_cal_cmd_held;
    @(posedge i_clk) disable iff (!past_valid) src_cal_r && state_r != S_IDLE |-> i_cal_cmd_valid && $stable(
        i_cal_cmd
    );
  endproperty
  a_cal_cmd_held :
  assert property (p_cal_cmd_held);

  property p_start_chip_in_range;
    @(posedge i_clk) disable iff (!reset_done) o_accept_valid |-> int'(cmd_chip) <= MAX_CHIP;
  endproperty
  a_start_chip_in_range :
  assert property (p_start_chip_in_range);
`endif

endmodule
