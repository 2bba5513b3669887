// Correlator lane
//
// The lane runs one 256-sample block of one channel at a time. Two context
// slots alternate, so the next block's context and first ring words arrive
// while the current block runs, and a block costs 257 cycles when the next one
// is ready. Events of a block sit uncommitted in a small queue until its last
// sample, so a block abandoned on a late ring read leaves no event.
module jsh_corr_lane
  import jsh_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch from the scheduler
    input  logic      i_disp_valid,
    input  dispatch_t i_disp,
    output logic      o_disp_ready,

    // Write-back to the scheduler
    output logic       o_wb_valid,
    output writeback_t o_wb,
    input  logic       i_wb_ready,

    // Ring reads per band
    output logic [NUM_BANDS-1:0]                         o_rd_valid,
    output logic [NUM_BANDS-1:0][$clog2(RING_WORDS)-1:0] o_rd_addr,
    input  logic [NUM_BANDS-1:0]                         i_rd_ready,
    input  logic [NUM_BANDS-1:0]                         i_rd_data_valid,
    input  logic [NUM_BANDS-1:0][       RING_WORD_W-1:0] i_rd_data,
    input  logic [NUM_BANDS-1:0][  SAMPLES_PER_WORD-1:0] i_rd_flags,

    // Band time
    input block_t    [     NUM_BANDS-1:0] i_writer_block,
    input tic_next_t [     NUM_BANDS-1:0] i_tic_next,
    input logic      [UPDATE_DELAY_W-1:0] i_update_delay,

    // Dumps and latches
    output logic   o_ev_valid,
    output event_t o_ev,
    input  logic   i_ev_ready
);

  localparam int NUM_SLOTS_LANE = 2;
  localparam int SUB_IDX_W = $clog2(SAMPLES_PER_WORD);
  localparam int BUF_DEPTH = 4;
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH) + 1;
  localparam int START_WORDS = 2;

  typedef logic [BUF_CNT_W-1:0] buf_cnt_t;

  function automatic int band_index(input logic [BAND_W-1:0] band);
    return (NUM_BANDS > 1) ? int'(band) : 0;
  endfunction

  // Context slots
  logic [NUM_SLOTS_LANE-1:0] slot_valid_r;
  logic [NUM_SLOTS_LANE-1:0] slot_fetched_r;
  logic [NUM_SLOTS_LANE-1:0] slot_started_r;
  logic [NUM_SLOTS_LANE-1:0] slot_done_r;
  logic [NUM_SLOTS_LANE-1:0] slot_abandon_r;
  logic [NUM_SLOTS_LANE-1:0] slot_dumped_r;
  logic [NUM_SLOTS_LANE-1:0] slot_tic_hit_r;

  ch_t slot_ch_r[NUM_SLOTS_LANE];
  block_t slot_block_r[NUM_SLOTS_LANE];
  ch_ctx_t slot_ctx_r[NUM_SLOTS_LANE];
  block_t slot_overwrite_r[NUM_SLOTS_LANE];
  block_t slot_next_block_r[NUM_SLOTS_LANE];
  block_t slot_apply_same_r[NUM_SLOTS_LANE];
  block_t slot_apply_next_r[NUM_SLOTS_LANE];
  block_t slot_gate_block_r[NUM_SLOTS_LANE];
  logic [BLOCK_SHIFT-1:0] slot_tic_offset_r[NUM_SLOTS_LANE];
  logic [TIC_NUM_W-1:0] slot_tic_num_r[NUM_SLOTS_LANE];
  latch_payload_t slot_latch_r[NUM_SLOTS_LANE];
  logic [BAND_W-1:0] slot_band[NUM_SLOTS_LANE];
  gen_t slot_gen[NUM_SLOTS_LANE];
  ch_cfg_t slot_cfg[NUM_SLOTS_LANE];

  logic disp_slot_r;
  logic disp_fire;

  // Ring fetch and word buffer
  logic fetched;
  logic fetched_slot;
  logic req_accept;
  logic req_late;
  logic req_slot;
  logic [BAND_W-1:0] req_band;
  buf_cnt_t buf_count;
  logic [RING_WORD_W-1:0] buf_word;
  logic [SAMPLES_PER_WORD-1:0] buf_word_flags;
  logic buf_word_bad;
  logic buf_pop;

  // Block run
  logic running_r;
  logic run_slot_r;
  logic [BLOCK_SHIFT-1:0] offset_r;
  logic start;
  logic issue;
  logic issue_first;
  logic issue_last;
  logic issue_latch;
  sample_t issue_sample;
  logic issue_flag;
  tic_next_t start_view;
  logic start_earlier_hit;
  logic start_current_hit;

  // Datapath outputs
  nco_state_t nco_cur;
  logic dp_wrap;
  logic nco_save_r;
  logic nco_save_slot_r;
  logic end_valid;
  logic end_bad;
  logic [BLOCK_SHIFT-1:0] end_offset;
  logic end_first;
  logic end_last;
  logic end_latch;
  logic end_slot;
  logic end_dump;
  logic [EPOCH_W-1:0] end_epoch;
  corr_acc_t end_dump_acc;
  blank_counts_t end_dump_blank;
  corr_acc_t dp_acc;
  blank_counts_t dp_blank;
  logic acc_save_r;
  logic acc_save_slot_r;

  // Events
  logic ev_room;
  logic push_dump;
  logic block_end;
  block_t dump_apply_block;
  logic [NUM_SLOTS_LANE-1:0] slot_drained;

  // Write-back
  logic wb_slot_r;
  logic wb_fire;
  ch_ctx_t wb_ctx;

  // Dispatch into the free slot
  assign o_disp_ready = !slot_valid_r[disp_slot_r];
  assign disp_fire = i_disp_valid && o_disp_ready;

  // Slot fields for the fetch and the events
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS_LANE; slot++) begin
      slot_band[slot] = slot_ctx_r[slot].cfg.band;
      slot_gen[slot]  = slot_ctx_r[slot].gen;
      slot_cfg[slot]  = slot_ctx_r[slot].cfg;
    end
  end

  // Ring fetch
  assign buf_pop = issue && (offset_r[SUB_IDX_W-1:0] == SUB_IDX_W'(SAMPLES_PER_WORD - 1));

  jsh_lane_fetch #(
      .LANE          (LANE),
      .NUM_SLOTS_LANE(NUM_SLOTS_LANE),
      .BUF_DEPTH     (BUF_DEPTH)
  ) u_fetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot_valid    (slot_valid_r),
      .i_slot_fetched  (slot_fetched_r),
      .i_slot_band     (slot_band),
      .i_slot_block    (slot_block_r),
      .i_slot_overwrite(slot_overwrite_r),
      .o_fetched       (fetched),
      .o_fetched_slot  (fetched_slot),
      .o_req_accept    (req_accept),
      .o_req_late      (req_late),
      .o_req_slot      (req_slot),
      .o_req_band      (req_band),
      .o_rd_valid      (o_rd_valid),
      .o_rd_addr       (o_rd_addr),
      .i_rd_ready      (i_rd_ready),
      .i_rd_data_valid (i_rd_data_valid),
      .i_rd_data       (i_rd_data),
      .i_rd_flags      (i_rd_flags),
      .i_writer_block  (i_writer_block),
      .i_pop           (buf_pop),
      .o_count         (buf_count),
      .o_word          (buf_word),
      .o_word_flags    (buf_word_flags),
      .o_word_bad      (buf_word_bad)
  );

  // Block start and sample issue
  assign start = !running_r && slot_valid_r[run_slot_r] && !slot_started_r[run_slot_r] &&
      (buf_count >= buf_cnt_t'(START_WORDS)) && ev_room;
  // Latch the TIC that lies in the block. After a TIC restart the band shows
  // two, and both can lie in one block only if software restarts in the block
  // of the TIC it passed last. The earlier one is taken then.
  assign start_view = i_tic_next[band_index(slot_ctx_r[run_slot_r].cfg.band)];
  assign start_earlier_hit = start_view.earlier.valid &&
      (start_view.earlier.sample[SAMPLE_IDX_W-1:BLOCK_SHIFT] == slot_block_r[run_slot_r]);
  assign start_current_hit = start_view.current.valid &&
      (start_view.current.sample[SAMPLE_IDX_W-1:BLOCK_SHIFT] == slot_block_r[run_slot_r]);

  assign issue = running_r && (buf_count != '0);
  assign issue_first = (offset_r == '0);
  assign issue_last = (offset_r == '1);
  assign issue_latch = slot_tic_hit_r[run_slot_r] && (offset_r == slot_tic_offset_r[run_slot_r]);
  assign issue_sample = buf_word[offset_r[SUB_IDX_W-1:0]*SAMPLE_W+:SAMPLE_W];
  assign issue_flag = buf_word_flags[offset_r[SUB_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r  <= 1'b0;
      run_slot_r <= 1'b0;
      offset_r   <= '0;
    end else begin
      if (start) begin
        running_r <= 1'b1;
        offset_r  <= '0;
      end else if (issue) begin
        offset_r <= offset_r + 1'b1;
        if (issue_last) begin
          running_r  <= 1'b0;
          run_slot_r <= !run_slot_r;
        end
      end
    end
  end

  // The NCO state goes back to the context in the cycle after the last sample,
  // once the carrier cycle count has taken its last carry. No sample issues in
  // that cycle, and a block start loads the datapath only at its end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nco_save_r <= 1'b0;
      nco_save_slot_r <= 1'b0;
    end else begin
      nco_save_r <= issue && issue_last;
      nco_save_slot_r <= run_slot_r;
    end
  end

  jsh_lane_dp u_dp (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (start),
      .i_start_nco         (slot_ctx_r[run_slot_r].nco),
      .i_start_words       (slot_ctx_r[run_slot_r].words),
      .i_start_half_spacing(slot_ctx_r[run_slot_r].cfg.half_spacing),
      .i_start_acc         (slot_ctx_r[run_slot_r].acc),
      .i_start_blank       (slot_ctx_r[run_slot_r].blank),
      .i_issue             (issue),
      .i_sample            (issue_sample),
      .i_flag              (issue_flag),
      .i_bad               (buf_word_bad),
      .i_offset            (offset_r),
      .i_first             (issue_first),
      .i_last              (issue_last),
      .i_latch             (issue_latch),
      .i_slot              (run_slot_r),
      .o_nco_cur           (nco_cur),
      .o_wrap              (dp_wrap),
      .o_end_valid         (end_valid),
      .o_end_bad           (end_bad),
      .o_end_offset        (end_offset),
      .o_end_first         (end_first),
      .o_end_last          (end_last),
      .o_end_latch         (end_latch),
      .o_end_slot          (end_slot),
      .o_end_dump          (end_dump),
      .o_end_epoch         (end_epoch),
      .o_end_dump_acc      (end_dump_acc),
      .o_end_dump_blank    (end_dump_blank),
      .o_acc               (dp_acc),
      .o_blank             (dp_blank)
  );

  jsh_lane_events #(
      .LANE          (LANE),
      .NUM_SLOTS_LANE(NUM_SLOTS_LANE)
  ) u_events (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_disp_fire       (disp_fire),
      .i_disp_slot       (disp_slot_r),
      .i_start           (start),
      .o_room            (ev_room),
      .i_slot_ch         (slot_ch_r),
      .i_slot_gen        (slot_gen),
      .i_slot_cfg        (slot_cfg),
      .i_slot_block      (slot_block_r),
      .i_slot_next_block (slot_next_block_r),
      .i_slot_apply_same (slot_apply_same_r),
      .i_slot_apply_next (slot_apply_next_r),
      .i_slot_latch      (slot_latch_r),
      .i_slot_abandon    (slot_abandon_r),
      .i_end_valid       (end_valid),
      .i_end_bad         (end_bad),
      .i_end_offset      (end_offset),
      .i_end_first       (end_first),
      .i_end_last        (end_last),
      .i_end_latch       (end_latch),
      .i_end_slot        (end_slot),
      .i_end_dump        (end_dump),
      .i_end_epoch       (end_epoch),
      .i_end_dump_acc    (end_dump_acc),
      .i_end_dump_blank  (end_dump_blank),
      .o_push_dump       (push_dump),
      .o_block_end       (block_end),
      .o_dump_apply_block(dump_apply_block),
      .o_drained         (slot_drained),
      .o_ev_valid        (o_ev_valid),
      .o_ev              (o_ev),
      .i_ev_ready        (i_ev_ready)
  );

  // Slot control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_slot_r <= 1'b0;
      wb_slot_r <= 1'b0;
      slot_valid_r <= '0;
      slot_fetched_r <= '0;
      slot_started_r <= '0;
      slot_done_r <= '0;
      slot_abandon_r <= '0;
      slot_dumped_r <= '0;
      slot_tic_hit_r <= '0;
    end else begin
      if (disp_fire) begin
        disp_slot_r <= !disp_slot_r;
        slot_valid_r[disp_slot_r] <= 1'b1;
        slot_fetched_r[disp_slot_r] <= 1'b0;
        slot_started_r[disp_slot_r] <= 1'b0;
        slot_done_r[disp_slot_r] <= 1'b0;
        slot_abandon_r[disp_slot_r] <= 1'b0;
        slot_dumped_r[disp_slot_r] <= 1'b0;
        slot_tic_hit_r[disp_slot_r] <= 1'b0;
      end

      if (fetched) begin
        slot_fetched_r[fetched_slot] <= 1'b1;
      end

      if (req_accept && req_late) begin
        slot_abandon_r[req_slot] <= 1'b1;
      end

      if (start) begin
        slot_started_r[run_slot_r] <= 1'b1;
        slot_tic_hit_r[run_slot_r] <= start_earlier_hit || start_current_hit;
      end

      if (push_dump) begin
        slot_dumped_r[end_slot] <= 1'b1;
      end

      if (block_end) begin
        slot_done_r[end_slot] <= 1'b1;
      end

      if (wb_fire) begin
        wb_slot_r <= !wb_slot_r;
        slot_valid_r[wb_slot_r] <= 1'b0;
      end
    end
  end

  // The accumulators go into the context a cycle after the block ends,
  // from the datapath's register, so the wide slot select is not behind the
  // last add. A write-back in that cycle takes them from the datapath, and the
  // slot cannot be dispatched or started again before the next.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_save_r <= 1'b0;
    end else begin
      acc_save_r <= block_end;
    end
    acc_save_slot_r <= end_slot;
  end

  // Slot data
  always_ff @(posedge i_clk) begin
    if (disp_fire) begin
      slot_ch_r[disp_slot_r] <= i_disp.ch;
      slot_block_r[disp_slot_r] <= i_disp.block;
      slot_ctx_r[disp_slot_r] <= i_disp.ctx;
      slot_overwrite_r[disp_slot_r] <= i_disp.block + block_t'(RING_BLOCKS);
      slot_next_block_r[disp_slot_r] <= i_disp.block + 1'b1;
      slot_apply_same_r[disp_slot_r] <= i_disp.block + block_t'(i_update_delay) + block_t'(1);
      slot_apply_next_r[disp_slot_r] <= i_disp.block + block_t'(i_update_delay) + block_t'(2);
    end

    if (start) begin
      slot_tic_offset_r[run_slot_r] <= start_earlier_hit ? start_view.earlier.sample[BLOCK_SHIFT-1:0] :
          start_view.current.sample[BLOCK_SHIFT-1:0];
      slot_tic_num_r[run_slot_r] <= start_earlier_hit ? start_view.earlier.num : start_view.current.num;
    end

    if (issue && issue_latch) begin
      slot_latch_r[run_slot_r].carr_cycles <= nco_cur.carr_cycles;
      slot_latch_r[run_slot_r].carr_frac <= nco_cur.carr_frac;
      slot_latch_r[run_slot_r].epoch <= nco_cur.epoch;
      slot_latch_r[run_slot_r].chip <= nco_cur.chip;
      slot_latch_r[run_slot_r].code_frac <= nco_cur.code_frac;
      slot_latch_r[run_slot_r].words <= slot_ctx_r[run_slot_r].words;
      slot_latch_r[run_slot_r].tic <= slot_tic_num_r[run_slot_r];
    end

    if (nco_save_r) begin
      slot_ctx_r[nco_save_slot_r].nco <= nco_cur;
    end

    if (acc_save_r) begin
      slot_ctx_r[acc_save_slot_r].acc   <= dp_acc;
      slot_ctx_r[acc_save_slot_r].blank <= dp_blank;
    end

    if (push_dump) begin
      slot_gate_block_r[end_slot] <= dump_apply_block;
    end
  end

  // Write-back once every event of the block has left
  assign o_wb_valid = slot_valid_r[wb_slot_r] && slot_done_r[wb_slot_r] && slot_drained[wb_slot_r];
  assign wb_fire = o_wb_valid && i_wb_ready;
  always_comb begin
    wb_ctx = slot_ctx_r[wb_slot_r];
    if (acc_save_r && acc_save_slot_r == wb_slot_r) begin
      wb_ctx.acc   = dp_acc;
      wb_ctx.blank = dp_blank;
    end
  end

  always_comb begin
    o_wb.ch = slot_ch_r[wb_slot_r];
    o_wb.block = slot_block_r[wb_slot_r];
    o_wb.ctx = wb_ctx;
    o_wb.abandoned = slot_abandon_r[wb_slot_r];
    o_wb.gate_arm = slot_dumped_r[wb_slot_r] && !slot_abandon_r[wb_slot_r] && (wb_ctx.cfg.mode == MODE_CLOSED);
    o_wb.gate_block = slot_gate_block_r[wb_slot_r];
  end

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

  logic [NUM_SLOTS_LANE-1:0] chk_late_read_r;
  logic [NUM_SLOTS_LANE-1:0] chk_wrapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_late_read_r <= '0;
      chk_wrapped_r   <= '0;
    end else begin
      if (disp_fire) begin
        chk_late_read_r[disp_slot_r] <= 1'b0;
        chk_wrapped_r[disp_slot_r]   <= 1'b0;
      end
      if (req_accept && (i_writer_block[band_index(
              req_band
          )] - slot_block_r[req_slot] >= block_t'(RING_BLOCKS))) begin
        chk_late_read_r[req_slot] <= 1'b1;
      end
      if (issue && dp_wrap) begin
        chk_wrapped_r[run_slot_r] <= 1'b1;
      end
    end
  end

  property p_sample_per_cycle;
    @(posedge i_clk) disable iff (!reset_done) running_r |-> issue;
  endproperty
  a_sample_per_cycle :
  assert property (p_sample_per_cycle)
  else $error("lane %0d: no ring word for a running block", LANE);

  property p_one_epoch;
    @(posedge i_clk) disable iff (!reset_done) issue && dp_wrap |-> !chk_wrapped_r[run_slot_r];
  endproperty
  a_one_epoch :
  assert property (p_one_epoch)
  else $error("lane %0d: two epochs in one block", LANE);

  property p_no_late_word;
    @(posedge i_clk) disable iff (!reset_done) o_wb_valid && !o_wb.abandoned |-> !chk_late_read_r[wb_slot_r];
  endproperty
  a_no_late_word :
  assert property (p_no_late_word)
  else $error("lane %0d: block used a ring word read after the writer reached it", LANE);

  property p_acc_save_alone;
    @(posedge i_clk) disable iff (!reset_done)
        acc_save_r |-> !(disp_fire && disp_slot_r == acc_save_slot_r) &&
        !(start && run_slot_r == acc_save_slot_r);
  endproperty
  a_acc_save_alone :
  assert property (p_acc_save_alone)
  else $error("lane %0d: slot reused while its accumulators are saved", LANE);

  property p_dispatch_complete;
    @(posedge i_clk) disable iff (!reset_done) disp_fire |-> i_disp.block < i_writer_block[band_index(
        i_disp.ctx.cfg.band
    )];
  endproperty
  a_dispatch_complete :
  assert property (p_dispatch_complete)
  else $error("lane %0d: dispatch of an incomplete block", LANE);

  property p_wb_stable;
    @(posedge i_clk) disable iff (!past_valid) o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
        o_wb
    );
  endproperty
  a_wb_stable :
  assert property (p_wb_stable)
  else $error("lane %0d: write-back changed before it was taken", LANE);
`endif

endmodule
