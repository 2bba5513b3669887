// Measurement unit: TICs, records and the record ring
//
// Each band has its own TIC sequence, and the writer passing a TIC sample
// parks a TIC header with both bands' indices in that band's slot. The record
// former takes parked headers first, then events from the end of the chain,
// builds one record at a time (looking up the biases for a latch) and either
// pushes it whole into the record FIFO or drops and counts it. The chain is
// held only while a record is being built, never by the ring writer.
module jsh_meas
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Measurement window
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // End of the event chain
    input  logic         i_cev_valid,
    input  chain_event_t i_cev,
    output logic         o_cev_ready,
    output logic         o_released_valid,
    output ch_t          o_released_ch,

    // Time base
    input  sidx_t     [NUM_BANDS-1:0]                i_sample_index,
    input  logic      [NUM_BANDS-1:0][    GEN_W-1:0] i_timebase_gen,
    output tic_next_t [NUM_BANDS-1:0]                o_tic_next,
    output logic      [NUM_BANDS-1:0][TIC_NUM_W-1:0] o_tic_count,
    output logic      [NUM_BANDS-1:0]                o_tic_enabled,

    // Bias lookup, answered in the next cycle
    output bias_req_t o_bias_req,
    input  bias_rsp_t i_bias_rsp,

    // Record writes to the AXI master
    output logic                      o_aw_valid,
    output axi_req_t                  o_aw,
    input  logic                      i_aw_ready,
    output logic                      o_w_valid,
    output logic     [AXI_DATA_W-1:0] o_w_data,
    output logic                      o_w_last,
    input  logic                      i_w_ready,
    input  logic                      i_b_valid,
    input  logic     [           1:0] i_b_resp,

    output logic o_irq_rec_drop,
    output logic o_irq_rec_axi_error,
    output logic o_irq_rec_threshold
);

  localparam int PTR_W = 22;
  localparam int FIFO_WORDS = 512;
  localparam int ROOM_W = $clog2(FIFO_WORDS) + 1;
  localparam logic [31:0] TIC_PERIOD_MIN = 32'((RING_BLOCKS + 1) * BLOCK_SAMPLES);
  localparam logic [31:0] RING_SIZE_MAX = 32'h0100_0000;
  localparam logic [7:0] CH_NONE = 8'hFF;
  localparam int MAX_REC_WORDS = 8;

  // Registers

  logic  [           2:0]                ctrl_r;
  logic  [AXI_ADDR_W-1:6]                ring_base_r;
  logic  [          24:6]                ring_size_r;
  logic  [     PTR_W-1:0]                ring_rd_r;
  logic  [          24:0]                threshold_r;
  logic  [          31:0]                dropped_r;
  logic  [ NUM_BANDS-1:0][         31:0] tic_period_r;
  sidx_t [ NUM_BANDS-1:0]                tic_base_r;
  logic  [ NUM_BANDS-1:0]                tic_enable_r;
  logic  [ NUM_BANDS-1:0]                tic_start_r;

  logic                                  writer_enable;
  logic                                  dump_enable;
  logic                                  status_enable;
  logic  [     PTR_W-1:0]                ring_size_words;
  logic  [     PTR_W-1:0]                ring_wr;
  logic                                  writer_stopped;
  logic                                  writer_busy;
  logic  [           1:0]                last_bresp;
  logic  [ NUM_BANDS-1:0][TIC_NUM_W-1:0] tic_count;

  assign writer_enable = ctrl_r[0];
  assign dump_enable = ctrl_r[1];
  assign status_enable = ctrl_r[2];
  assign ring_size_words = {ring_size_r, 3'b000};

  // Request decode, offset in the low bits of the 1 KB aligned window
  logic                     req_busy_r;
  logic                     req_new;
  logic        [       9:0] offset;
  logic                     band_reg;
  logic        [BAND_W-1:0] reg_band;
  logic        [       4:0] band_offset;
  logic        [      31:0] wdata;
  logic                     ring_locked;
  reg_rsp_t                 rsp_r;
  logic        [      31:0] rdata;
  logic                     rsp_error;
  logic                     rsp_refused;
  cmd_result_e              refuse_code;
  logic                     clear_stop;
  logic                     reset_pointers;

  assign req_new = i_reg_req.valid && !req_busy_r;
  assign offset = i_reg_req.addr[9:0];
  assign wdata = i_reg_req.wdata;
  assign band_reg = (offset >= 10'(REG_TIC_PERIOD)) && (offset < 10'(int'(REG_TIC_PERIOD) + 2 * int'(MEAS_BAND_STRIDE)));
  assign reg_band = offset[5];
  assign band_offset = 5'(offset - 10'(REG_TIC_PERIOD));
  assign ring_locked = writer_enable || writer_busy;

  // Registers of the addressed band
  logic  [         31:0] sel_period;
  sidx_t                 sel_base;
  logic                  sel_enable;
  logic  [TIC_NUM_W-1:0] sel_count;
  sidx_t                 sel_index;

  always_comb begin
    sel_period = '0;
    sel_base   = '0;
    sel_enable = 1'b0;
    sel_count  = '0;
    sel_index  = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (reg_band == BAND_W'(band)) begin
        sel_period = tic_period_r[band];
        sel_base   = tic_base_r[band];
        sel_enable = tic_enable_r[band];
        sel_count  = tic_count[band];
        sel_index  = i_sample_index[band];
      end
    end
  end

  // Read data and write checks
  always_comb begin
    rdata = '0;
    rsp_error = 1'b0;
    rsp_refused = 1'b0;
    refuse_code = CMD_OK;
    if (band_reg) begin
      if (int'(reg_band) >= NUM_BANDS) begin
        rsp_error = 1'b1;
      end else begin
        case (band_offset)
          5'(REG_TIC_PERIOD - REG_TIC_PERIOD): begin
            rdata = sel_period;
            if (i_reg_req.write && wdata < TIC_PERIOD_MIN) begin
              rsp_refused = 1'b1;
              refuse_code = CMD_BAD_ARG;
            end else if (i_reg_req.write && sel_enable) begin
              rsp_refused = 1'b1;
              refuse_code = CMD_WRITE_LOCKED;
            end
          end
          5'(REG_TIC_BASE_LO - REG_TIC_PERIOD), 5'(REG_TIC_BASE_HI - REG_TIC_PERIOD): begin
            rdata = band_offset[3] ? 32'(sel_base[SAMPLE_IDX_W-1:32]) : sel_base[31:0];
            if (i_reg_req.write && sel_enable) begin
              rsp_refused = 1'b1;
              refuse_code = CMD_WRITE_LOCKED;
            end
          end
          5'(REG_TIC_COUNT - REG_TIC_PERIOD): rdata = sel_count;
          5'(REG_TIC_CTRL - REG_TIC_PERIOD): begin
            rdata = 32'(sel_enable);
            if (i_reg_req.write && wdata[0] && !sel_enable) begin
              if (sel_period < TIC_PERIOD_MIN) begin
                rsp_refused = 1'b1;
                refuse_code = CMD_BAD_ARG;
              end else if (block_of(sel_base) < block_of(sel_index)) begin
                rsp_refused = 1'b1;
                refuse_code = CMD_START_LATE;
              end
            end
          end
          default: rsp_error = 1'b1;
        endcase
      end
    end else begin
      case (offset)
        10'(REG_MEAS_CTRL): rdata = 32'(ctrl_r);
        10'(REG_RING_BASE_LO), 10'(REG_RING_BASE_HI): begin
          rdata = (offset == 10'(REG_RING_BASE_LO)) ? {ring_base_r[31:6], 6'd0} : 32'(ring_base_r[AXI_ADDR_W-1:32]);
          if (i_reg_req.write && ring_locked) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_WRITE_LOCKED;
          end
        end
        10'(REG_RING_SIZE): begin
          rdata = {7'd0, ring_size_r, 6'd0};
          if (i_reg_req.write && wdata > RING_SIZE_MAX) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_BAD_ARG;
          end else if (i_reg_req.write && ring_locked) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_WRITE_LOCKED;
          end
        end
        10'(REG_RING_WR): rdata = {7'd0, ring_wr, 3'b000};
        10'(REG_RING_RD): begin
          rdata = {7'd0, ring_rd_r, 3'b000};
          if (i_reg_req.write && wdata[31:3] >= 29'(ring_size_words)) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_BAD_ARG;
          end
        end
        10'(REG_RING_THRESHOLD): rdata = {7'd0, threshold_r};
        10'(REG_REC_DROPPED): rdata = dropped_r;
        10'(REG_REC_STATUS): rdata = {28'd0, last_bresp, 1'b0, writer_stopped};
        default: rsp_error = 1'b1;
      endcase
    end
  end

  // Register writes and the response
  logic do_write;

  assign do_write = req_new && i_reg_req.write && !rsp_error && !rsp_refused;
  assign clear_stop = do_write && !band_reg && (offset == 10'(REG_REC_STATUS)) && wdata[0];
  assign reset_pointers = do_write && !band_reg && (offset == 10'(REG_RING_SIZE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_busy_r <= 1'b0;
      rsp_r <= '0;
      ctrl_r <= '0;
      ring_base_r <= '0;
      ring_size_r <= '0;
      ring_rd_r <= '0;
      threshold_r <= '0;
      tic_period_r <= '0;
      tic_base_r <= '0;
      tic_enable_r <= '0;
      tic_start_r <= '0;
    end else begin
      if (req_new) begin
        req_busy_r <= 1'b1;
      end else if (!i_reg_req.valid) begin
        req_busy_r <= 1'b0;
      end
      rsp_r.valid   <= req_new;
      rsp_r.rdata   <= rsp_refused ? 32'(refuse_code) : (i_reg_req.write ? '0 : rdata);
      rsp_r.error   <= rsp_error;
      rsp_r.refused <= rsp_refused && i_reg_req.write;
      tic_start_r   <= '0;

      if (do_write && band_reg) begin
        case (band_offset)
          5'(REG_TIC_PERIOD - REG_TIC_PERIOD): tic_period_r[reg_band] <= wdata;
          5'(REG_TIC_BASE_LO - REG_TIC_PERIOD): tic_base_r[reg_band][31:0] <= wdata;
          5'(REG_TIC_BASE_HI - REG_TIC_PERIOD):
          tic_base_r[reg_band][SAMPLE_IDX_W-1:32] <= wdata[SAMPLE_IDX_W-33:0];
          5'(REG_TIC_CTRL - REG_TIC_PERIOD): begin
            tic_enable_r[reg_band] <= wdata[0];
            tic_start_r[reg_band]  <= wdata[0] && !sel_enable;
          end
          default: ;
        endcase
      end else if (do_write) begin
        case (offset)
          10'(REG_MEAS_CTRL): ctrl_r <= wdata[2:0];
          10'(REG_RING_BASE_LO): ring_base_r[31:6] <= wdata[31:6];
          10'(REG_RING_BASE_HI): ring_base_r[AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
          10'(REG_RING_SIZE): begin
            ring_size_r <= wdata[24:6];
            ring_rd_r   <= '0;
          end
          10'(REG_RING_RD): ring_rd_r <= wdata[PTR_W+2:3];
          10'(REG_RING_THRESHOLD): threshold_r <= wdata[24:0];
          default: ;
        endcase
      end
    end
  end

  assign o_reg_rsp = rsp_r;

  // TICs

  // One parked TIC header per band
  logic  [NUM_BANDS-1:0]                           park_valid_r;
  logic  [NUM_BANDS-1:0][TIC_NUM_W-1:0]            park_num_r;
  sidx_t [NUM_BANDS-1:0]                           park_sample_r;
  sidx_t [NUM_BANDS-1:0][MAX_BANDS-1:0]            park_index_r;
  logic  [NUM_BANDS-1:0][MAX_BANDS-1:0][GEN_W-1:0] park_gen_r;
  logic  [NUM_BANDS-1:0]                           tic_pass;
  logic  [NUM_BANDS-1:0][TIC_NUM_W-1:0]            tic_pass_num;
  sidx_t [NUM_BANDS-1:0]                           tic_pass_sample;
  logic  [NUM_BANDS-1:0]                           park_take;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_tic
    jsh_tic_gen u_tic_gen (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (tic_enable_r[band]),
        .i_start       (tic_start_r[band]),
        .i_base        (tic_base_r[band]),
        .i_period      (tic_period_r[band]),
        .i_sample_index(i_sample_index[band]),
        .i_slot_free   (!park_valid_r[band]),
        .o_pass        (tic_pass[band]),
        .o_pass_num    (tic_pass_num[band]),
        .o_pass_sample (tic_pass_sample[band]),
        .o_tic_next    (o_tic_next[band]),
        .o_count       (tic_count[band])
    );
  end

  assign o_tic_count   = tic_count;
  assign o_tic_enabled = tic_enable_r;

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
        if (tic_pass[band]) begin
          park_valid_r[band] <= 1'b1;
          park_num_r[band] <= tic_pass_num[band];
          park_sample_r[band] <= tic_pass_sample[band];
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

  // Record former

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
    tic_waiting = |park_valid_r;
    tic_pick = '0;
    for (int band = NUM_BANDS - 1; band >= 0; band--) begin
      if (park_valid_r[band]) begin
        tic_pick = BAND_W'(band);
      end
    end
  end

  assign o_cev_ready = (state_r == F_IDLE) && !tic_waiting;
  assign cev_fire = i_cev_valid && o_cev_ready;

  always_comb begin
    makes_record = 1'b0;
    if (writer_enable) begin
      unique case (i_cev.ev.kind)
        EV_START, EV_STOP: makes_record = status_enable;
        EV_DUMP: makes_record = dump_enable;
        EV_LATCH: makes_record = 1'b1;
        default: makes_record = 1'b0;
      endcase
    end
  end

  // Bias lookup and corrected phases
  bias_rsp_t          bias_r;
  logic        [32:0] carr_low_r;
  logic        [31:0] carr_high;
  logic signed [33:0] code_frac_r;
  logic        [31:0] carr_bias_high;
  logic        [63:0] carr_corrected;
  logic        [ 8:0] chip_corrected;
  logic        [22:0] epoch_corrected;
  logic        [31:0] frac_corrected;

  assign o_bias_req = '{band: ev_band, slot: ev_r.ev.slot, tic: latch.tic};
  // The bias sits in bits 31:16 of the 64-bit phase, so the high word only
  // sees its sign
  assign carr_bias_high = {32{bias_r.carr_bias[BIAS_W-1]}};
  assign carr_high = latch.carr_cycles - carr_bias_high - 32'(carr_low_r[32]);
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
  logic     [       ROOM_W-1:0]            room;
  rec_hdr_t                                header;
  logic                                    push;
  logic                                    push_end;
  logic     [        REC_W-1:0]            push_data;

  // Per-band fields of the TIC being formed and of the event's band
  logic     [    TIC_NUM_W-1:0]            tic_park_num;
  sidx_t                                   tic_park_sample;
  sidx_t    [    MAX_BANDS-1:0]            tic_park_index;
  logic     [    MAX_BANDS-1:0][GEN_W-1:0] tic_park_gen;
  logic     [        GEN_W-1:0]            tic_gen_sel;
  logic     [        GEN_W-1:0]            ev_gen_sel;

  always_comb begin
    tic_park_num = '0;
    tic_park_sample = '0;
    tic_park_index = '0;
    tic_park_gen = '0;
    tic_gen_sel = '0;
    ev_gen_sel = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (tic_band_r == BAND_W'(band)) begin
        tic_park_num = park_num_r[band];
        tic_park_sample = park_sample_r[band];
        tic_park_index = park_index_r[band];
        tic_park_gen = park_gen_r[band];
        tic_gen_sel = i_timebase_gen[band];
      end
      if (ev_band == BAND_W'(band)) begin
        ev_gen_sel = i_timebase_gen[band];
      end
    end
  end

  function automatic logic [REC_W-1:0] acc_pair(input logic signed [ACC_W-1:0] i_part,
                                                input logic signed [ACC_W-1:0] q_part);
    return {32'(i_part), 32'(q_part)};
  endfunction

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
    end else begin
      rch = 8'(ev_r.ev.ch);
      rflags[REC_FLAG_BAND] = ev_r.ev.band;
      rflags[REC_FLAG_COASTED] = ev_r.loop.coasted && (ev_r.ev.kind == EV_LATCH || ev_r.ev.kind == EV_DUMP);
      rtbgen = ev_gen_sel;
      unique case (ev_r.ev.kind)
        EV_LATCH: begin
          rtype = REC_MEAS;
          rlen = 4'(REC_MEAS_WORDS);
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
          words[1] = {ev_r.ev.epoch, 16'd0, ev_r.ev.gen, 8'd0};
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
    end
  end

  assign keep = !writer_stopped && (room >= ROOM_W'(rlen_r));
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= F_IDLE;
      ev_r <= '0;
      ev_is_tic_r <= 1'b0;
      tic_band_r <= '0;
      bias_r <= '0;
      carr_low_r <= '0;
      code_frac_r <= '0;
      rtype_r <= '0;
      rch_r <= '0;
      rlen_r <= '0;
      rflags_r <= '0;
      rtbgen_r <= '0;
      words_r <= '0;
      seq_r <= '0;
      word_index_r <= '0;
    end else begin
      unique case (state_r)
        F_IDLE: begin
          if (tic_waiting) begin
            ev_is_tic_r <= 1'b1;
            tic_band_r  <= tic_pick;
            if (writer_enable) begin
              state_r <= F_COMPOSE;
            end
          end else if (cev_fire) begin
            ev_r <= i_cev;
            ev_is_tic_r <= 1'b0;
            if (makes_record) begin
              state_r <= (i_cev.ev.kind == EV_LATCH) ? F_LOOKUP : F_COMPOSE;
            end
          end
        end
        F_LOOKUP: state_r <= F_BIAS;
        F_BIAS: begin
          bias_r <= i_bias_rsp;
          carr_low_r <= {1'b0, latch.carr_frac} - {1'b0, i_bias_rsp.carr_bias, 16'd0};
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
        end
        F_EMIT: begin
          seq_r <= push_end ? seq_r + 1'b1 : seq_r;
          word_index_r <= word_index_r + 1'b1;
          if (push_end) begin
            state_r <= F_IDLE;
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
  assign o_released_ch = released_ch_r;

  // Record FIFO and ring writer

  logic [1:0] writer_drops;

  jsh_rec_writer #(
      .FIFO_WORDS(FIFO_WORDS),
      .PTR_W     (PTR_W)
  ) u_writer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_base           ({ring_base_r, 6'd0}),
      .i_size           (ring_size_words),
      .i_rd             (ring_rd_r),
      .i_threshold_bytes(threshold_r),
      .i_reset_pointers (reset_pointers),
      .i_clear_stop     (clear_stop),
      .i_push           (push),
      .i_push_data      (push_data),
      .i_push_end       (push_end),
      .i_push_len       (rlen_r),
      .i_former_busy    (state_r == F_EMIT),
      .o_room           (room),
      .o_wr             (ring_wr),
      .o_stopped        (writer_stopped),
      .o_busy           (writer_busy),
      .o_last_bresp     (last_bresp),
      .o_drop_count     (writer_drops),
      .o_irq_axi_error  (o_irq_rec_axi_error),
      .o_irq_threshold  (o_irq_rec_threshold),
      .o_aw_valid       (o_aw_valid),
      .o_aw             (o_aw),
      .i_aw_ready       (i_aw_ready),
      .o_w_valid        (o_w_valid),
      .o_w_data         (o_w_data),
      .o_w_last         (o_w_last),
      .i_w_ready        (i_w_ready),
      .i_b_valid        (i_b_valid),
      .i_b_resp         (i_b_resp)
  );

  // Drop count, saturating. The drops of a cycle are registered before the
  // add, so the reset and the record former stay off the 33-bit carry chain.
  logic [ 1:0] drops;
  logic [ 1:0] drops_r;
  logic [32:0] dropped_sum;
  logic        irq_drop_r;

  assign drops = 2'(former_drop) + writer_drops;
  assign dropped_sum = {1'b0, dropped_r} + 33'(drops_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r    <= '0;
      dropped_r  <= '0;
      irq_drop_r <= 1'b0;
    end else begin
      drops_r    <= drops;
      dropped_r  <= dropped_sum[32] ? '1 : dropped_sum[31:0];
      irq_drop_r <= (drops != '0);
    end
  end

  assign o_irq_rec_drop = irq_drop_r;

  // Unused fields of the chain event
  logic unused_fields;
  assign unused_fields = ^{ev_r.ev.mode, ev_r.ev.profile, ev_r.ev.apply_block, ev_r.loop.freq_lock,
                           ev_r.loop.doppler, ev_r.loop.coh_ms, ev_r.mtm, i_reg_req.addr[REG_ADDR_W-1:10]};

  // Assertions
`ifndef SYNTHESIS
  property p_chain_waits_only_on_former;
    @(posedge i_clk) disable iff (!i_rst_n) !o_cev_ready |-> state_r != F_IDLE || tic_waiting;
  endproperty
  a_chain_waits_only_on_former :
  assert property (p_chain_waits_only_on_former);

  property p_chain_not_held_long;
    @(posedge i_clk) disable iff (!i_rst_n) i_cev_valid && !o_cev_ready |-> ##[1:40] o_cev_ready;
  endproperty
  a_chain_not_held_long :
  assert property (p_chain_not_held_long);

  property p_record_whole;
    @(posedge i_clk) disable iff (!i_rst_n) push && !push_end |=> push;
  endproperty
  a_record_whole :
  assert property (p_record_whole);

  property p_response_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.valid |-> i_reg_req.valid && !$past(
        o_reg_rsp.valid
    );
  endproperty
  a_response_once :
  assert property (p_response_once);

  property p_tic_slot_order;
    @(posedge i_clk) disable iff (!i_rst_n) (tic_pass & park_valid_r) == '0;
  endproperty
  a_tic_slot_order :
  assert property (p_tic_slot_order);
`endif

endmodule
