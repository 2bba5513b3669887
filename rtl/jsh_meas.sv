// Measurement unit: TICs, records and the record ring
//
// Each band's TIC generator follows that band's sample index and reports every
// TIC the writer passes. The record former turns those passes and the events at
// the end of the chain into records, and the ring writer copies them into the
// record ring. This module holds the register window and the drop count.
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
    input  block_t    [NUM_BANDS-1:0]                i_writer_block,
    input  logic      [NUM_BANDS-1:0]                i_tap_valid,
    input  sidx_t     [NUM_BANDS-1:0]                i_tap_index,
    input  logic      [NUM_BANDS-1:0]                i_tap_notched,
    input  logic      [NUM_BANDS-1:0]                i_tap_flag,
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
  localparam int TIC_BURST_WORDS = NUM_CHANNELS * REC_MEAS_WORDS + NUM_BANDS * REC_TIC_WORDS;
  localparam logic [31:0] TIC_PERIOD_MIN = 32'((RING_BLOCKS + 1) * BLOCK_SAMPLES);
  localparam logic [31:0] RING_SIZE_MAX = 32'h0100_0000;
  localparam int RECORD_WORDS_MAX = (REC_MEAS_WORDS > REC_DUMP_WORDS) ? REC_MEAS_WORDS : REC_DUMP_WORDS;

  // The smallest ring holds the longest record and the free word, in whole
  // 64-byte units. A smaller one would hold its first long record in the FIFO
  // for good.
  localparam logic [31:0] RING_SIZE_MIN = 32'(((RECORD_WORDS_MAX + 1) * 8 + 63) / 64 * 64);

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
  reg_req_t                 req_q_r;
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
  logic                     size_write_r;
  logic        [      24:6] size_value_r;

  // The request is registered before it is decoded. Decode, range and lock
  // checks and the register write behind the bus request came within 10 ps
  // of the clock, and the bus lets a unit answer later than the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_q_r <= '0;
    end else begin
      req_q_r <= i_reg_req;
    end
  end

  assign req_new = req_q_r.valid && !req_busy_r;
  assign offset = req_q_r.addr[9:0];
  assign wdata = req_q_r.wdata;
  assign band_reg = (offset >= 10'(REG_TIC_PERIOD)) && (offset < 10'(int'(REG_TIC_PERIOD) + 2 * int'(MEAS_BAND_STRIDE)));
  assign reg_band = offset[5];
  assign band_offset = 5'(offset - 10'(REG_TIC_PERIOD));
  assign ring_locked = writer_enable || writer_busy;

  // Restart checks of each band's TIC sequence
  logic [NUM_BANDS-1:0] restart_busy;
  logic [NUM_BANDS-1:0] base_passed;

  // Registers of the addressed band
  logic   [         31:0] sel_period;
  sidx_t                  sel_base;
  logic                   sel_enable;
  logic   [TIC_NUM_W-1:0] sel_count;
  logic                   sel_period_short;
  logic                   sel_base_late;
  logic                   sel_restart_busy;

  // Index after each band's latest jump over dropped samples. The tap's flag
  // history does not reach across such a jump, so a base below it is refused.
  // One overrun drops at most 65,535 samples, so the low bits of the index
  // tell a jump from a step.
  localparam int STEP_W = 17;

  logic  [NUM_BANDS-1:0][STEP_W-1:0] index_low_r;
  sidx_t [NUM_BANDS-1:0]             jump_end_r;
  logic  [NUM_BANDS-1:0]             jump;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_jump
    assign jump[band] = i_sample_index[band][STEP_W-1:0] - index_low_r[band] > STEP_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_low_r <= '0;
      jump_end_r  <= '0;
    end else begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        index_low_r[band] <= i_sample_index[band][STEP_W-1:0];
        if (jump[band]) begin
          jump_end_r[band] <= i_sample_index[band];
        end
      end
    end
  end

  // Enable checks of each band, taken every cycle on that cycle's W and
  // sample index, so that the decode only selects a flag. A request is then
  // checked against the band as it was in the cycle it appeared on the bus,
  // as the generator's own checks are. A late base lies below W, in or below
  // the block of a passed TIC (from the generator), or below the index that
  // the band's latest overrun left.
  logic [NUM_BANDS-1:0] period_short_r;
  logic [NUM_BANDS-1:0] base_late_r;
  logic [NUM_BANDS-1:0] base_late;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_base_late
    logic before_jump;

    assign before_jump = (tic_base_r[band] < jump_end_r[band]) ||
        (jump[band] && (tic_base_r[band] < i_sample_index[band]));
    assign base_late[band] = (block_of(tic_base_r[band]) < i_writer_block[band]) || before_jump;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_short_r <= '0;
      base_late_r <= '0;
    end else begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        period_short_r[band] <= tic_period_r[band] < TIC_PERIOD_MIN;
      end
      base_late_r <= base_late;
    end
  end

  always_comb begin
    sel_period = '0;
    sel_base = '0;
    sel_enable = 1'b0;
    sel_count = '0;
    sel_period_short = 1'b0;
    sel_base_late = 1'b0;
    sel_restart_busy = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (reg_band == BAND_W'(band)) begin
        sel_period = tic_period_r[band];
        sel_base = tic_base_r[band];
        sel_enable = tic_enable_r[band];
        sel_count = tic_count[band];
        sel_period_short = period_short_r[band];
        sel_base_late = base_late_r[band] || base_passed[band];
        sel_restart_busy = restart_busy[band];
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
            if (req_q_r.write && wdata < TIC_PERIOD_MIN) begin
              rsp_refused = 1'b1;
              refuse_code = CMD_BAD_ARG;
            end else if (req_q_r.write && sel_enable) begin
              rsp_refused = 1'b1;
              refuse_code = CMD_WRITE_LOCKED;
            end
          end
          5'(REG_TIC_BASE_LO - REG_TIC_PERIOD), 5'(REG_TIC_BASE_HI - REG_TIC_PERIOD): begin
            rdata = band_offset[3] ? 32'(sel_base[SAMPLE_IDX_W-1:32]) : sel_base[31:0];
            if (req_q_r.write && sel_enable) begin
              rsp_refused = 1'b1;
              refuse_code = CMD_WRITE_LOCKED;
            end
          end
          5'(REG_TIC_COUNT - REG_TIC_PERIOD): rdata = sel_count;
          5'(REG_TIC_CTRL - REG_TIC_PERIOD): begin
            rdata = 32'(sel_enable);
            if (req_q_r.write && wdata[0] && !sel_enable) begin
              if (sel_period_short) begin
                rsp_refused = 1'b1;
                refuse_code = CMD_BAD_ARG;
              end else if (sel_base_late) begin
                rsp_refused = 1'b1;
                refuse_code = CMD_START_LATE;
              end else if (sel_restart_busy) begin
                rsp_refused = 1'b1;
                refuse_code = CMD_BUSY;
              end
            end
          end
          default: rsp_error = 1'b1;
        endcase
      end
    end else begin
      case (offset)
        10'(REG_MEAS_CTRL): begin
          rdata = 32'(ctrl_r);
          if (req_q_r.write && wdata[0] && {7'd0, ring_size_r, 6'd0} < RING_SIZE_MIN) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_BAD_ARG;
          end
        end
        10'(REG_RING_BASE_LO), 10'(REG_RING_BASE_HI): begin
          rdata = (offset == 10'(REG_RING_BASE_LO)) ? {ring_base_r[31:6], 6'd0} : 32'(ring_base_r[AXI_ADDR_W-1:32]);
          if (req_q_r.write && ring_locked) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_WRITE_LOCKED;
          end
        end
        10'(REG_RING_SIZE): begin
          rdata = {7'd0, ring_size_r, 6'd0};
          if (req_q_r.write && (wdata < RING_SIZE_MIN || wdata > RING_SIZE_MAX)) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_BAD_ARG;
          end else if (req_q_r.write && ring_locked) begin
            rsp_refused = 1'b1;
            refuse_code = CMD_WRITE_LOCKED;
          end
        end
        10'(REG_RING_WR): rdata = {7'd0, ring_wr, 3'b000};
        10'(REG_RING_RD): begin
          rdata = {7'd0, ring_rd_r, 3'b000};
          if (req_q_r.write && wdata[31:3] >= 29'(ring_size_words)) begin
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

  assign do_write   = req_new && req_q_r.write && !rsp_error && !rsp_refused;
  assign clear_stop = do_write && !band_reg && (offset == 10'(REG_REC_STATUS)) && wdata[0];

  // The base and period registers take their own write enables with only the
  // checks that apply to them, because do_write waits for every write check of the
  // window (the ring pointer compare among them). They write in the same
  // cases as do_write would.
  logic tic_base_write;
  logic tic_period_write;
  logic ring_base_write;

  assign tic_base_write = req_new && req_q_r.write && band_reg && (int'(reg_band) < NUM_BANDS) &&
      !sel_enable && ((band_offset == 5'(REG_TIC_BASE_LO - REG_TIC_PERIOD)) ||
                      (band_offset == 5'(REG_TIC_BASE_HI - REG_TIC_PERIOD)));
  assign tic_period_write = req_new && req_q_r.write && band_reg && (int'(reg_band) < NUM_BANDS) &&
      !sel_enable && (wdata >= TIC_PERIOD_MIN) && (band_offset == 5'(REG_TIC_PERIOD - REG_TIC_PERIOD));
  assign ring_base_write = req_new && req_q_r.write && !band_reg && !ring_locked &&
      ((offset == 10'(REG_RING_BASE_LO)) || (offset == 10'(REG_RING_BASE_HI)));

  // A ring size write takes effect one cycle after the request, together with
  // the pointer reset. The reset then starts from a register, which keeps the
  // write decode off the writer's pointer adds.
  assign reset_pointers = size_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_busy_r <= 1'b0;
      rsp_r <= '0;
      ctrl_r <= '0;
      ring_base_r <= '0;
      ring_size_r <= '0;
      ring_rd_r <= '0;
      size_write_r <= 1'b0;
      size_value_r <= '0;
      threshold_r <= '0;
      tic_period_r <= '0;
      tic_base_r <= '0;
      tic_enable_r <= '0;
      tic_start_r <= '0;
    end else begin
      if (req_new) begin
        req_busy_r <= 1'b1;
      end else if (!req_q_r.valid) begin
        req_busy_r <= 1'b0;
      end
      rsp_r.valid   <= req_new;
      rsp_r.rdata   <= rsp_refused ? 32'(refuse_code) : (req_q_r.write ? '0 : rdata);
      rsp_r.error   <= rsp_error;
      rsp_r.refused <= rsp_refused && req_q_r.write;
      tic_start_r   <= '0;
      size_write_r  <= do_write && !band_reg && (offset == 10'(REG_RING_SIZE));
      size_value_r  <= wdata[24:6];

      if (tic_period_write) begin
        tic_period_r[reg_band] <= wdata;
      end
      if (do_write && band_reg) begin
        case (band_offset)
          5'(REG_TIC_CTRL - REG_TIC_PERIOD): begin
            tic_enable_r[reg_band] <= wdata[0];
            tic_start_r[reg_band]  <= wdata[0] && !sel_enable;
          end
          default: ;
        endcase
      end else if (do_write) begin
        case (offset)
          10'(REG_MEAS_CTRL): ctrl_r <= wdata[2:0];
          10'(REG_RING_RD): ring_rd_r <= wdata[PTR_W+2:3];
          10'(REG_RING_THRESHOLD): threshold_r <= wdata[24:0];
          default: ;
        endcase
      end

      if (tic_base_write && !band_offset[3]) begin
        tic_base_r[reg_band][31:0] <= wdata;
      end else if (tic_base_write) begin
        tic_base_r[reg_band][SAMPLE_IDX_W-1:32] <= wdata[SAMPLE_IDX_W-33:0];
      end

      if (ring_base_write && (offset == 10'(REG_RING_BASE_LO))) begin
        ring_base_r[31:6] <= wdata[31:6];
      end else if (ring_base_write) begin
        ring_base_r[AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
      end

      if (size_write_r) begin
        ring_size_r <= size_value_r;
        ring_rd_r   <= '0;
      end
    end
  end

  assign o_reg_rsp = rsp_r;

  // TICs

  logic  [NUM_BANDS-1:0]                                    slot_free;
  logic  [NUM_BANDS-1:0]                                    tic_pass;
  logic  [NUM_BANDS-1:0][           3:0]                    tic_notched;
  logic  [NUM_BANDS-1:0][ TIC_NUM_W-1:0]                    tic_pass_num;
  sidx_t [NUM_BANDS-1:0]                                    tic_pass_sample;
  logic  [NUM_BANDS-1:0][BLANK_TICS-1:0][BLANK_TOTAL_W-1:0] tic_blanked;
  logic  [NUM_BANDS-1:0][ TIC_NUM_W-1:0]                    blank_steps;
  logic  [NUM_BANDS-1:0]                                    header_busy;
  logic  [NUM_BANDS-1:0]                                    earlier_valid;
  logic  [NUM_BANDS-1:0]                                    earlier_notched;
  sidx_t [NUM_BANDS-1:0]                                    earlier_sample;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_tic
    jsh_tic_gen u_tic_gen (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_enable         (tic_enable_r[band]),
        .i_start          (tic_start_r[band]),
        .i_base           (tic_base_r[band]),
        .i_period         (tic_period_r[band]),
        .i_sample_index   (i_sample_index[band]),
        .i_tap_valid      (i_tap_valid[band]),
        .i_tap_index      (i_tap_index[band]),
        .i_tap_notched    (i_tap_notched[band]),
        .i_tap_flag       (i_tap_flag[band]),
        .o_notched        (tic_notched[band]),
        .o_blanked        (tic_blanked[band]),
        .o_blank_steps    (blank_steps[band]),
        .o_earlier_valid  (earlier_valid[band]),
        .o_earlier_notched(earlier_notched[band]),
        .o_earlier_sample (earlier_sample[band]),
        .i_slot_free      (slot_free[band]),
        .i_header_busy    (header_busy[band]),
        .o_pass           (tic_pass[band]),
        .o_pass_num       (tic_pass_num[band]),
        .o_pass_sample    (tic_pass_sample[band]),
        .o_restart_busy   (restart_busy[band]),
        .o_base_passed    (base_passed[band]),
        .o_tic_next       (o_tic_next[band]),
        .o_count          (tic_count[band])
    );
  end

  assign o_tic_count   = tic_count;
  assign o_tic_enabled = tic_enable_r;


  // Record former

  logic              push;
  logic              push_end;
  logic [ REC_W-1:0] push_data;
  logic [       3:0] push_len;
  logic              former_emitting;
  logic              former_drop;
  logic [ROOM_W-1:0] room;

  jsh_rec_former #(
      .ROOM_W(ROOM_W)
  ) u_former (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_writer_enable  (writer_enable),
      .i_dump_enable    (dump_enable),
      .i_status_enable  (status_enable),
      .i_tic_pass       (tic_pass),
      .i_tic_pass_num   (tic_pass_num),
      .i_tic_pass_sample(tic_pass_sample),
      .i_tic_notched    (tic_notched),
      .i_blanked        (tic_blanked),
      .i_blank_steps    (blank_steps),
      .i_earlier_valid  (earlier_valid),
      .i_earlier_notched(earlier_notched),
      .i_earlier_sample (earlier_sample),
      .o_slot_free      (slot_free),
      .o_header_busy    (header_busy),
      .i_sample_index   (i_sample_index),
      .i_timebase_gen   (i_timebase_gen),
      .i_cev_valid      (i_cev_valid),
      .i_cev            (i_cev),
      .o_cev_ready      (o_cev_ready),
      .o_released_valid (o_released_valid),
      .o_released_ch    (o_released_ch),
      .o_bias_req       (o_bias_req),
      .i_bias_rsp       (i_bias_rsp),
      .i_room           (room),
      .i_writer_stopped (writer_stopped),
      .o_push           (push),
      .o_push_data      (push_data),
      .o_push_end       (push_end),
      .o_push_len       (push_len),
      .o_emitting       (former_emitting),
      .o_drop           (former_drop)
  );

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
      .i_push_len       (push_len),
      .i_former_busy    (former_emitting),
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

  // Unused address bits
  logic unused_addr;
  assign unused_addr = ^req_q_r.addr[REG_ADDR_W-1:10];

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

  // Every channel's measurement record and both TIC headers fit with the
  // memory stalled
  if (TIC_BURST_WORDS > FIFO_WORDS) begin : g_fifo_too_small
    $error("record FIFO of %0d words below a TIC burst of %0d", FIFO_WORDS, TIC_BURST_WORDS);
  end

  // The ring minimum is taken from the measurement and dump records
  if (REC_TIC_WORDS > RECORD_WORDS_MAX || REC_STRING_WORDS > RECORD_WORDS_MAX ||
      REC_STATUS_WORDS > RECORD_WORDS_MAX) begin : g_record_too_long
    $error("a record is longer than the %0d words of the ring minimum", RECORD_WORDS_MAX);
  end

  property p_response_once;
    @(posedge i_clk) disable iff (!past_valid) o_reg_rsp.valid |-> i_reg_req.valid && !$past(
        o_reg_rsp.valid
    );
  endproperty
  a_response_once :
  assert property (p_response_once);

  // The period's own write enable writes exactly when the checks of the window do
  a_period_write :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      tic_period_write == (do_write && band_reg && (band_offset == 5'(REG_TIC_PERIOD - REG_TIC_PERIOD))));

  // Valid drops for a cycle after each response, or a held request looks new
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  a_ring_holds_record :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      writer_enable |-> {7'd0, ring_size_r, 6'd0} >= RING_SIZE_MIN);

  property p_size_commit_alone;
    @(posedge i_clk) disable iff (!reset_done) size_write_r |-> !req_new;
  endproperty
  a_size_commit_alone :
  assert property (p_size_commit_alone);

  // An index step carries at most the 65,535 drops of one overrun
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_index_step
    a_index_step :
    assert property (@(posedge i_clk) disable iff (!past_valid) i_sample_index[band] - $past(
        i_sample_index[band]
    ) <= SAMPLE_IDX_W'(65536));
  end
`endif

endmodule
