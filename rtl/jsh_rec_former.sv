// Record former of the measurement unit
//
// A TIC pass parks a header with both bands' indices in its band's slot, and
// the header waits there until the band's tap sequence has taken its blanked
// count. The former takes ready headers first, then events from the end of
// the chain, and builds one record at a time (looking up the biases for a latch). It then
// either pushes the record whole into the writer's FIFO or drops it, so the
// chain is held only while a record is being built.
module jsh_rec_former
  import jsh_pkg::*;
#(
    parameter int ROOM_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_writer_enable,
    input logic i_dump_enable,
    input logic i_status_enable,

    // TIC passes and the time base
    input  logic  [NUM_BANDS-1:0]                i_tic_pass,
    input  logic  [NUM_BANDS-1:0][TIC_NUM_W-1:0] i_tic_pass_num,
    input  sidx_t [NUM_BANDS-1:0]                i_tic_pass_sample,
    input  logic  [NUM_BANDS-1:0][          3:0] i_tic_notched,
    output logic  [NUM_BANDS-1:0]                o_slot_free,
    output logic  [NUM_BANDS-1:0]                o_header_busy,
    input  sidx_t [NUM_BANDS-1:0]                i_sample_index,
    input  logic  [NUM_BANDS-1:0][    GEN_W-1:0] i_timebase_gen,

    // Blanked counts of the last TICs by the low bits of their number, and
    // the number of TICs counted
    input logic [NUM_BANDS-1:0][BLANK_TICS-1:0][BLANK_TOTAL_W-1:0] i_blanked,
    input logic [NUM_BANDS-1:0][ TIC_NUM_W-1:0]                    i_blank_steps,

    // Notch flag of the last TIC before each band's latest restart
    input logic  [NUM_BANDS-1:0] i_earlier_valid,
    input logic  [NUM_BANDS-1:0] i_earlier_notched,
    input sidx_t [NUM_BANDS-1:0] i_earlier_sample,

    // End of the event chain
    input  logic         i_cev_valid,
    input  chain_event_t i_cev,
    output logic         o_cev_ready,
    output logic         o_released_valid,
    output ch_t          o_released_ch,

    // Bias lookup, answered in the next cycle
    output bias_req_t o_bias_req,
    input  bias_rsp_t i_bias_rsp,

    // Record words to the writer
    input  logic [ROOM_W-1:0] i_room,
    input  logic              i_writer_stopped,
    output logic              o_push,
    output logic [ REC_W-1:0] o_push_data,
    output logic              o_push_end,
    output logic [       3:0] o_push_len,
    output logic              o_emitting,
    output logic              o_drop
);

  localparam logic [7:0] CH_NONE = 8'hFF;
  localparam int MAX_REC_WORDS = 8;

  // One parked TIC header per band
  logic  [NUM_BANDS-1:0]                               park_valid_r;
  logic  [NUM_BANDS-1:0][    TIC_NUM_W-1:0]            park_num_r;
  sidx_t [NUM_BANDS-1:0]                               park_sample_r;
  sidx_t [NUM_BANDS-1:0][    MAX_BANDS-1:0]            park_index_r;
  logic  [NUM_BANDS-1:0][    MAX_BANDS-1:0][GEN_W-1:0] park_gen_r;
  logic  [NUM_BANDS-1:0][BLANK_TOTAL_W-1:0]            park_blanked_r;
  logic  [NUM_BANDS-1:0]                               park_counted_r;
  logic  [NUM_BANDS-1:0]                               park_ready;
  logic  [NUM_BANDS-1:0]                               park_take;

  localparam int BLANK_SLOT_W = $clog2(BLANK_TICS);

  assign o_slot_free = ~park_valid_r;
  assign park_ready  = park_valid_r & park_counted_r;

  // Both bands' indices are taken in the cycle the TIC is passed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= '0;
      park_num_r <= '0;
      park_sample_r <= '0;
      park_index_r <= '0;
      park_gen_r <= '0;
    end else begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (i_tic_pass[band]) begin
          park_valid_r[band] <= 1'b1;
          park_num_r[band] <= i_tic_pass_num[band];
          park_sample_r[band] <= i_tic_pass_sample[band];
          for (int other = 0; other < NUM_BANDS; other++) begin
            park_index_r[band][other] <= i_sample_index[other];
            park_gen_r[band][other]   <= i_timebase_gen[other];
          end
        end else if (park_take[band]) begin
          park_valid_r[band] <= 1'b0;
        end
      end
    end
  end

  // Blanked count of the parked TIC. The compare and the table read are
  // registered ahead of the former, so the slot reads ready two cycles after
  // the pass at the earliest, and the count is read again every cycle while
  // it waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_counted_r <= '0;
      park_blanked_r <= '0;
    end else begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        park_counted_r[band] <= park_valid_r[band] && (i_blank_steps[band] > park_num_r[band]);
        park_blanked_r[band] <= i_blanked[band][park_num_r[band][BLANK_SLOT_W-1:0]];
      end
    end
  end

  // Former states
  typedef enum logic [2:0] {
    F_IDLE = 3'd0,
    F_LOOKUP = 3'd1,
    F_BIAS = 3'd2,
    F_COMPOSE = 3'd3,
    F_DECIDE = 3'd4,
    F_EMIT = 3'd5
  } former_state_e;

  former_state_e               state_r;
  chain_event_t                ev_r;
  logic                        ev_is_tic_r;
  logic           [BAND_W-1:0] tic_band_r;
  latch_payload_t              latch;
  corr_acc_t                   acc;
  logic           [BAND_W-1:0] ev_band;
  logic                        tic_waiting;
  logic           [BAND_W-1:0] tic_pick;
  logic                        cev_fire;
  logic                        makes_record;

  assign latch = latch_payload_t'(ev_r.ev.payload[$bits(latch_payload_t)-1:0]);
  assign acc = corr_acc_t'(ev_r.ev.payload);
  assign ev_band = (NUM_BANDS > 1) ? ev_r.ev.band : '0;

  always_comb begin
    tic_waiting = |park_ready;
    tic_pick = '0;
    for (int band = NUM_BANDS - 1; band >= 0; band--) begin
      if (park_ready[band]) begin
        tic_pick = BAND_W'(band);
      end
    end
  end

  assign o_cev_ready = (state_r == F_IDLE) && !tic_waiting;
  assign cev_fire = i_cev_valid && o_cev_ready;

  always_comb begin
    makes_record = 1'b0;
    if (i_writer_enable) begin
      unique case (i_cev.ev.kind)
        EV_START, EV_STOP: makes_record = i_status_enable;
        EV_DUMP: makes_record = i_dump_enable || i_cev.mtm.string_epoch;
        EV_LATCH: makes_record = 1'b1;
        default: makes_record = 1'b0;
      endcase
    end
  end

  // A dump that ends a time mark also makes a string epoch record, after its
  // dump record when dump records are on
  logic               string_r;
  logic               string_due_r;

  // Bias lookup and corrected phases
  bias_rsp_t          bias_r;
  logic        [32:0] carr_low_r;
  logic        [31:0] carr_high;
  logic        [31:0] carr_high_r     [2];
  logic signed [33:0] code_frac_r;
  logic        [63:0] carr_corrected;
  logic        [ 8:0] chip_corrected;
  logic        [22:0] epoch_corrected;
  logic        [31:0] frac_corrected;

  assign o_bias_req = '{band: ev_band, slot: ev_r.ev.slot, tic: latch.tic};
  // The bias sits in bits 31:16 of the 64-bit phase, so the high word only
  // sees its sign. Both high words, without and with the borrow of the low
  // word, are formed in F_BIAS, and the borrow only selects between them.
  assign carr_high = carr_high_r[carr_low_r[32]];
  assign carr_corrected = {carr_high, carr_low_r[31:0]};

  // A borrow below chip 0 or a carry past chip 510 moves into the epoch
  always_comb begin
    chip_corrected  = latch.chip;
    epoch_corrected = latch.epoch[22:0];
    frac_corrected  = code_frac_r[31:0];
    if (code_frac_r < 0) begin
      if (latch.chip == 9'd0) begin
        chip_corrected  = 9'(CODE_LEN - 1);
        epoch_corrected = latch.epoch[22:0] - 1'b1;
      end else begin
        chip_corrected = latch.chip - 1'b1;
      end
    end else if (code_frac_r[32]) begin
      if (latch.chip == 9'(CODE_LEN - 1)) begin
        chip_corrected  = '0;
        epoch_corrected = latch.epoch[22:0] + 1'b1;
      end else begin
        chip_corrected = latch.chip + 1'b1;
      end
    end
  end

  // Record assembly
  logic     [              7:0]            rtype_r;
  logic     [              7:0]            rch_r;
  logic     [              3:0]            rlen_r;
  logic     [              3:0]            rflags_r;
  logic     [              7:0]            rtbgen_r;
  logic     [             31:0]            seq_r;
  logic     [MAX_REC_WORDS-1:0][REC_W-1:0] words_r;
  logic     [MAX_REC_WORDS-1:0][REC_W-1:0] words;
  logic     [              7:0]            rtype;
  logic     [              7:0]            rch;
  logic     [              3:0]            rlen;
  logic     [              3:0]            rflags;
  logic     [              7:0]            rtbgen;
  logic     [              2:0]            word_index_r;
  logic                                    keep;
  logic                                    former_drop;
  rec_hdr_t                                header;
  logic                                    push;
  logic                                    push_end;
  logic     [        REC_W-1:0]            push_data;

  // Per-band fields of the TIC being formed and of the event's band
  logic     [    TIC_NUM_W-1:0]            tic_park_num;
  sidx_t                                   tic_park_sample;
  sidx_t    [    MAX_BANDS-1:0]            tic_park_index;
  logic     [    MAX_BANDS-1:0][GEN_W-1:0] tic_park_gen;
  logic     [BLANK_TOTAL_W-1:0]            tic_park_blanked;
  logic     [  BLANK_COUNT_W:0]            dump_blanked_sum;
  logic     [BLANK_COUNT_W-1:0]            dump_blanked;
  logic     [        GEN_W-1:0]            tic_gen_sel;
  logic     [        GEN_W-1:0]            ev_gen_sel;
  logic     [              3:0]            ev_notched_sel;
  logic                                    ev_earlier_valid_sel;
  logic                                    ev_earlier_notched_sel;
  sidx_t                                   ev_earlier_sample_sel;
  logic                                    ev_notched;

  always_comb begin
    tic_park_num = '0;
    tic_park_sample = '0;
    tic_park_index = '0;
    tic_park_gen = '0;
    tic_park_blanked = '0;
    tic_gen_sel = '0;
    ev_gen_sel = '0;
    ev_notched_sel = '0;
    ev_earlier_valid_sel = 1'b0;
    ev_earlier_notched_sel = 1'b0;
    ev_earlier_sample_sel = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (tic_band_r == BAND_W'(band)) begin
        tic_park_num = park_num_r[band];
        tic_park_sample = park_sample_r[band];
        tic_park_index = park_index_r[band];
        tic_park_gen = park_gen_r[band];
        tic_park_blanked = park_blanked_r[band];
        tic_gen_sel = i_timebase_gen[band];
      end
      if (ev_band == BAND_W'(band)) begin
        ev_gen_sel = i_timebase_gen[band];
        ev_notched_sel = i_tic_notched[band];
        ev_earlier_valid_sel = i_earlier_valid[band];
        ev_earlier_notched_sel = i_earlier_notched[band];
        ev_earlier_sample_sel = i_earlier_sample[band];
      end
    end
  end

  // A latch of the TIC before the band's latest restart is told apart by its
  // sample, because the new sequence writes the table entry of the same low
  // TIC number again while lanes that lag may still latch the old one
  assign ev_notched = (ev_earlier_valid_sel && (ev_r.ev.sample == ev_earlier_sample_sel)) ?
      ev_earlier_notched_sel : ev_notched_sel[latch.tic[1:0]];

  function automatic logic [REC_W-1:0] acc_pair(input logic signed [ACC_W-1:0] i_part,
                                                input logic signed [ACC_W-1:0] q_part);
    return {32'(i_part), 32'(q_part)};
  endfunction

  // Flagged samples of a dump, saturating
  assign dump_blanked_sum = {1'b0, ev_r.ev.blank.first_blanked} + {1'b0, ev_r.ev.blank.second_blanked};
  assign dump_blanked = dump_blanked_sum[BLANK_COUNT_W] ? '1 : dump_blanked_sum[BLANK_COUNT_W-1:0];

  always_comb begin
    words = '0;
    rtype = REC_STATUS;
    rch = CH_NONE;
    rlen = 4'(REC_STATUS_WORDS);
    rflags = '0;
    rtbgen = '0;
    if (ev_is_tic_r) begin
      rtype = REC_TIC;
      rlen = 4'(REC_TIC_WORDS);
      rflags[REC_FLAG_BAND] = tic_band_r;
      rtbgen = tic_gen_sel;
      words[1] = {16'd0, tic_park_gen[1], tic_park_gen[0], tic_park_num};
      words[2] = {16'd0, tic_park_index[0]};
      words[3] = {16'd0, tic_park_index[1]};
      words[4] = {16'd0, tic_park_sample};
      words[5] = {32'd0, tic_park_blanked};
    end else begin
      rch = 8'(ev_r.ev.ch);
      rflags[REC_FLAG_BAND] = ev_r.ev.band;
      rflags[REC_FLAG_COASTED] = ev_r.loop.coasted && !string_r &&
          (ev_r.ev.kind == EV_LATCH || ev_r.ev.kind == EV_DUMP);
      rflags[REC_FLAG_BLANKED] = ev_r.loop.blanked && !string_r &&
          (ev_r.ev.kind == EV_LATCH || ev_r.ev.kind == EV_DUMP);
      rtbgen = ev_gen_sel;
      unique case (ev_r.ev.kind)
        EV_LATCH: begin
          rtype = REC_MEAS;
          rlen = 4'(REC_MEAS_WORDS);
          rflags[REC_FLAG_NOTCH] = ev_notched;
          words[1] = {
            latch.tic,
            ev_r.loop.cn0,
            ev_r.ev.gen,
            ev_r.ev.slot,
            ev_r.loop.state,
            ev_r.loop.phase_lock,
            ev_r.loop.code_lock
          };
          words[2] = {latch.carr_cycles, latch.carr_frac};
          words[3] = {latch.epoch[22:0], latch.chip, latch.code_frac};
          words[4] = {latch.words.carr_word, latch.words.code_word};
          words[5] = {bias_r.table_tic, bias_r.code_bias, bias_r.carr_bias};
          words[6] = carr_corrected;
          words[7] = {epoch_corrected, chip_corrected, frac_corrected};
        end
        EV_DUMP: begin
          rtype = REC_DUMP;
          rlen = 4'(REC_DUMP_WORDS);
          words[1] = {ev_r.ev.epoch, dump_blanked, ev_r.ev.gen, 8'd0};
          words[2] = {16'd0, ev_r.ev.sample};
          words[3] = acc_pair(acc.e_i, acc.e_q);
          words[4] = acc_pair(acc.p_i, acc.p_q);
          words[5] = acc_pair(acc.l_i, acc.l_q);
          words[6] = acc_pair(acc.n_i, acc.n_q);
          words[7] = acc_pair(acc.h_i, acc.h_q);
        end
        default: begin
          rtype = REC_STATUS;
          rlen = 4'(REC_STATUS_WORDS);
          rflags[REC_FLAG_START] = (ev_r.ev.kind == EV_START);
          words[1] = {ev_r.ev.reason, 12'd0, ev_r.ev.sample};
        end
      endcase
      if (string_r) begin
        rtype = REC_STRING;
        rlen = 4'(REC_STRING_WORDS);
        words = '0;
        words[1] = {ev_r.ev.gen, 6'd0, ev_r.mtm.string_lock, ev_r.mtm.polarity, ev_r.ev.sample};
      end
    end
  end

  assign keep = !i_writer_stopped && (i_room >= ROOM_W'(rlen_r));
  assign former_drop = (state_r == F_DECIDE) && !keep;
  assign header = '{
          rtype: rtype_r,
          ch: rch_r,
          len: rlen_r,
          flags: rflags_r,
          tbgen: rtbgen_r,
          seq: seq_r
      };
  assign push = (state_r == F_EMIT);
  assign push_end = push && (word_index_r == 3'(rlen_r - 1'b1));
  assign push_data = (word_index_r == '0) ? REC_W'(header) : words_r[word_index_r];

  always_comb begin
    park_take = '0;
    if (state_r == F_IDLE && tic_waiting) begin
      park_take[tic_pick] = 1'b1;
    end
  end

  // A band's TIC restart waits while a header of the band is parked or being
  // built
  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      o_header_busy[band] = park_valid_r[band] || ((state_r != F_IDLE) && ev_is_tic_r && (tic_band_r == BAND_W'(band)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= F_IDLE;
      ev_r <= '0;
      ev_is_tic_r <= 1'b0;
      tic_band_r <= '0;
      bias_r <= '0;
      carr_low_r <= '0;
      carr_high_r <= '{default: '0};
      code_frac_r <= '0;
      rtype_r <= '0;
      rch_r <= '0;
      rlen_r <= '0;
      rflags_r <= '0;
      rtbgen_r <= '0;
      words_r <= '0;
      seq_r <= '0;
      word_index_r <= '0;
      string_r <= 1'b0;
      string_due_r <= 1'b0;
    end else begin
      unique case (state_r)
        F_IDLE: begin
          if (tic_waiting) begin
            ev_is_tic_r <= 1'b1;
            tic_band_r  <= tic_pick;
            if (i_writer_enable) begin
              state_r <= F_COMPOSE;
            end
          end else if (cev_fire) begin
            ev_r <= i_cev;
            ev_is_tic_r <= 1'b0;
            string_r <= i_cev.ev.kind == EV_DUMP && i_cev.mtm.string_epoch && !i_dump_enable;
            string_due_r <= i_cev.ev.kind == EV_DUMP && i_cev.mtm.string_epoch && i_dump_enable;
            if (makes_record) begin
              state_r <= (i_cev.ev.kind == EV_LATCH) ? F_LOOKUP : F_COMPOSE;
            end
          end
        end
        F_LOOKUP: state_r <= F_BIAS;
        F_BIAS: begin
          bias_r <= i_bias_rsp;
          carr_low_r <= {1'b0, latch.carr_frac} - {1'b0, i_bias_rsp.carr_bias, 16'd0};
          carr_high_r[0] <= latch.carr_cycles + 32'(i_bias_rsp.carr_bias[BIAS_W-1]);
          carr_high_r[1] <= latch.carr_cycles + 32'(i_bias_rsp.carr_bias[BIAS_W-1]) - 1'b1;
          code_frac_r <= $signed(
              {2'b00, latch.code_frac}
          ) - 34'($signed(
              {i_bias_rsp.code_bias, 16'd0}
          ));
          state_r <= F_COMPOSE;
        end
        F_COMPOSE: begin
          rtype_r <= rtype;
          rch_r <= rch;
          rlen_r <= rlen;
          rflags_r <= rflags;
          rtbgen_r <= rtbgen;
          words_r <= words;
          state_r <= F_DECIDE;
        end
        F_DECIDE: begin
          word_index_r <= '0;
          state_r <= keep ? F_EMIT : F_IDLE;
          if (!keep && string_due_r) begin
            state_r <= F_COMPOSE;
            string_r <= 1'b1;
            string_due_r <= 1'b0;
          end
        end
        F_EMIT: begin
          seq_r <= push_end ? seq_r + 1'b1 : seq_r;
          word_index_r <= word_index_r + 1'b1;
          if (push_end) begin
            state_r <= string_due_r ? F_COMPOSE : F_IDLE;
            string_r <= string_due_r;
            string_due_r <= 1'b0;
          end
        end
        default:  state_r <= F_IDLE;
      endcase
      if (former_drop) begin
        seq_r <= seq_r + 1'b1;
      end
    end
  end

  // Release of a stopped channel
  logic released_r;
  ch_t  released_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= 1'b0;
      released_ch_r <= '0;
    end else begin
      released_r <= cev_fire && (i_cev.ev.kind == EV_STOP);
      released_ch_r <= i_cev.ev.ch;
    end
  end

  assign o_released_valid = released_r;
  assign o_released_ch    = released_ch_r;


  // Records to the writer
  assign o_push           = push;
  assign o_push_data      = push_data;
  assign o_push_end       = push_end;
  assign o_push_len       = rlen_r;
  assign o_emitting       = (state_r == F_EMIT);
  assign o_drop           = former_drop;

  // Unused fields of the chain event
  logic unused_fields;
  assign unused_fields = ^{ev_r.ev.mode, ev_r.ev.profile, ev_r.ev.apply_block, ev_r.loop.freq_lock,
                           ev_r.ev.blank.first_samples, ev_r.ev.blank.second_samples,
                           ev_r.loop.doppler, ev_r.loop.coh_ms, ev_r.mtm.symbol_sync,
                           ev_r.mtm.string_epoch, ev_r.mtm.string_epoch_count};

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

  property p_chain_waits_only_on_former;
    @(posedge i_clk) disable iff (!reset_done) !o_cev_ready |-> state_r != F_IDLE || tic_waiting;
  endproperty
  a_chain_waits_only_on_former :
  assert property (p_chain_waits_only_on_former);

  property p_chain_not_held_long;
    @(posedge i_clk) disable iff (!past_valid) i_cev_valid && !o_cev_ready |-> ##[1:40] o_cev_ready;
  endproperty
  a_chain_not_held_long :
  assert property (p_chain_not_held_long);

  property p_record_whole;
    @(posedge i_clk) disable iff (!past_valid) push && !push_end |=> push;
  endproperty
  a_record_whole :
  assert property (p_record_whole);

  property p_tic_slot_order;
    @(posedge i_clk) disable iff (!reset_done) (i_tic_pass & park_valid_r) == '0;
  endproperty
  a_tic_slot_order :
  assert property (p_tic_slot_order);

  // A TIC header is built only after its count was taken, and before a later
  // TIC of its band takes the same table entry
  logic [TIC_NUM_W-1:0] build_steps;
  always_comb begin
    build_steps = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (tic_band_r == BAND_W'(band)) build_steps = i_blank_steps[band];
    end
  end

  a_tic_count_taken :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      state_r == F_COMPOSE && ev_is_tic_r |->
      build_steps > tic_park_num && build_steps <= tic_park_num + TIC_NUM_W'(BLANK_TICS))
  else $error("TIC %0d header built after %0d counted TICs", tic_park_num, build_steps);

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_blank_checks
    a_blank_entry_kept :
    assert property (@(posedge i_clk) disable iff (!reset_done)
        park_valid_r[band] |->
        {1'b0, i_blank_steps[band]} <= {1'b0, park_num_r[band]} + (TIC_NUM_W + 1)'(BLANK_TICS))
    else
      $error(
          "band %0d: blanked count of parked TIC %0d overwritten after %0d counted TICs",
          band,
          park_num_r[band],
          i_blank_steps[band]
      );
  end
`endif

endmodule
