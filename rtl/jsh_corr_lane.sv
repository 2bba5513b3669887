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
  localparam int BLOCK_WORDS = BLOCK_SAMPLES / SAMPLES_PER_WORD;
  localparam int WORD_IDX_W = $clog2(BLOCK_WORDS);
  localparam int SUB_IDX_W = $clog2(SAMPLES_PER_WORD);
  localparam int RING_ADDR_W = $clog2(RING_WORDS);
  localparam int RING_BLOCK_W = RING_ADDR_W - WORD_IDX_W;
  localparam int BUF_DEPTH = 4;
  localparam int BUF_IDX_W = $clog2(BUF_DEPTH);
  localparam int BUF_CNT_W = BUF_IDX_W + 1;
  localparam int EV_DEPTH = 4;
  localparam int EV_IDX_W = $clog2(EV_DEPTH);
  localparam int EV_PTR_W = EV_IDX_W + 1;
  localparam int EVENTS_PER_BLOCK = 2;
  localparam int START_WORDS = 2;

  typedef logic [EV_PTR_W-1:0] ev_ptr_t;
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
  logic [1:0] slot_pushed_r[NUM_SLOTS_LANE];
  ev_ptr_t slot_ev_left_r[NUM_SLOTS_LANE];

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

  logic disp_slot_r;
  logic disp_fire;

  // Ring requests and returns
  logic rd_slot_r;
  logic [WORD_IDX_W-1:0] rd_word_r;
  logic req_valid_r;
  logic [BAND_W-1:0] req_band_r;
  logic [RING_ADDR_W-1:0] req_addr_r;
  logic req_slot_r;
  logic req_accept;
  logic req_late;
  logic req_load;
  logic can_fetch;
  buf_cnt_t fetch_occupancy;

  logic [RING_RD_LATENCY-1:0] ret_valid_r;
  logic [RING_RD_LATENCY-1:0] ret_bad_r;
  logic [RING_RD_LATENCY-1:0][BAND_W-1:0] ret_band_r;
  logic ret_push;
  buf_cnt_t inflight;

  // Word buffer
  logic [RING_WORD_W-1:0] buf_data_r[BUF_DEPTH];
  logic [BUF_DEPTH-1:0] buf_bad_r;
  logic [BUF_IDX_W-1:0] buf_head_r;
  logic [BUF_IDX_W-1:0] buf_tail_r;
  buf_cnt_t buf_count_r;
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
  tic_next_t start_tic;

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
  corr_acc_t dp_acc;
  logic acc_save_r;
  logic acc_save_slot_r;

  // Event queue
  event_t ev_q_r[EV_DEPTH];
  ev_ptr_t ev_wr_r;
  ev_ptr_t ev_commit_r;
  ev_ptr_t ev_rd_r;
  logic [EV_PTR_W-1:0] ev_reserved_r;
  ev_ptr_t ev_wr_nxt;
  ev_ptr_t ev_commit_nxt;
  ev_ptr_t ev_rd_nxt;
  logic [EV_PTR_W-1:0] ev_reserved_nxt;
  logic [EV_PTR_W:0] ev_free;
  logic ev_pop;
  logic push_dump;
  logic push_latch;
  logic ev_push;
  logic [1:0] ev_push_count;
  logic block_end;
  logic [1:0] end_pushed;
  event_t ev_common;
  event_t ev_dump;
  event_t ev_latch;
  gen_t end_gen;
  logic [BAND_W-1:0] end_band;
  slot_idx_t end_nco_slot;
  ch_mode_e end_mode;
  logic [PROFILE_W-1:0] end_profile;
  latch_payload_t end_latch_payload;

  // Write-back
  logic wb_slot_r;
  logic wb_fire;
  ch_ctx_t wb_ctx;

  // Dispatch into the free slot
  assign o_disp_ready = !slot_valid_r[disp_slot_r];
  assign disp_fire = i_disp_valid && o_disp_ready;

  // Ring request
  assign can_fetch = slot_valid_r[rd_slot_r] && !slot_fetched_r[rd_slot_r];

  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < RING_RD_LATENCY; stage++) begin
      inflight = inflight + buf_cnt_t'(ret_valid_r[stage]);
    end
  end

  assign fetch_occupancy = buf_count_r + inflight + buf_cnt_t'(req_valid_r);
  assign req_accept = req_valid_r && i_rd_ready[band_index(req_band_r)];
  assign req_late = i_writer_block[band_index(req_band_r)] >= slot_overwrite_r[req_slot_r];
  assign req_load = (!req_valid_r || req_accept) && can_fetch && (fetch_occupancy < buf_cnt_t'(BUF_DEPTH));

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      o_rd_valid[band] = req_valid_r && (band_index(req_band_r) == band);
      o_rd_addr[band]  = req_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      rd_slot_r   <= 1'b0;
      rd_word_r   <= '0;
      ret_valid_r <= '0;
    end else begin
      if (req_load) begin
        req_valid_r <= 1'b1;
        rd_word_r   <= rd_word_r + 1'b1;
        if (rd_word_r == WORD_IDX_W'(BLOCK_WORDS - 1)) begin
          rd_slot_r <= !rd_slot_r;
        end
      end else if (req_accept) begin
        req_valid_r <= 1'b0;
      end
      ret_valid_r <= {ret_valid_r[RING_RD_LATENCY-2:0], req_accept};
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_band_r <= slot_ctx_r[rd_slot_r].cfg.band;
      req_addr_r <= {slot_block_r[rd_slot_r][RING_BLOCK_W-1:0], rd_word_r};
      req_slot_r <= rd_slot_r;
    end
    ret_bad_r  <= {ret_bad_r[RING_RD_LATENCY-2:0], req_late};
    ret_band_r <= {ret_band_r[RING_RD_LATENCY-2:0], req_band_r};
  end

  // Word buffer
  assign ret_push = ret_valid_r[RING_RD_LATENCY-1];
  assign buf_pop  = issue && (offset_r[SUB_IDX_W-1:0] == SUB_IDX_W'(SAMPLES_PER_WORD - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_head_r  <= '0;
      buf_tail_r  <= '0;
      buf_count_r <= '0;
    end else begin
      if (ret_push) begin
        buf_tail_r <= buf_tail_r + 1'b1;
      end
      if (buf_pop) begin
        buf_head_r <= buf_head_r + 1'b1;
      end
      buf_count_r <= buf_count_r + buf_cnt_t'(ret_push) - buf_cnt_t'(buf_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_push) begin
      buf_data_r[buf_tail_r] <= i_rd_data[band_index(ret_band_r[RING_RD_LATENCY-1])];
      buf_bad_r[buf_tail_r]  <= ret_bad_r[RING_RD_LATENCY-1];
    end
  end

  // Block start and sample issue
  assign ev_free = (EV_PTR_W + 1)'(EV_DEPTH) - (EV_PTR_W + 1)'(ev_wr_r - ev_rd_r) - (EV_PTR_W + 1)'(ev_reserved_r);
  assign start = !running_r && slot_valid_r[run_slot_r] && !slot_started_r[run_slot_r] &&
      (buf_count_r >= buf_cnt_t'(START_WORDS)) && (ev_free >= (EV_PTR_W + 1)'(EVENTS_PER_BLOCK));
  assign start_tic = i_tic_next[band_index(slot_ctx_r[run_slot_r].cfg.band)];

  assign issue = running_r && (buf_count_r != '0);
  assign issue_first = (offset_r == '0);
  assign issue_last = (offset_r == '1);
  assign issue_latch = slot_tic_hit_r[run_slot_r] && (offset_r == slot_tic_offset_r[run_slot_r]);
  assign issue_sample = buf_data_r[buf_head_r][offset_r[SUB_IDX_W-1:0]*SAMPLE_W+:SAMPLE_W];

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
      .i_issue             (issue),
      .i_sample            (issue_sample),
      .i_bad               (buf_bad_r[buf_head_r]),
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
      .o_acc               (dp_acc)
  );

  // Events of the sample leaving the datapath
  assign push_dump = end_valid && !end_bad && end_dump;
  assign push_latch = end_valid && !end_bad && end_latch;
  assign ev_push = push_dump || push_latch;
  assign ev_push_count = 2'(push_dump) + 2'(push_latch);
  assign block_end = end_valid && end_last;
  assign end_pushed = slot_pushed_r[end_slot] + ev_push_count;
  assign end_gen = slot_ctx_r[end_slot].gen;
  assign end_band = slot_ctx_r[end_slot].cfg.band;
  assign end_nco_slot = slot_ctx_r[end_slot].cfg.slot;
  assign end_mode = slot_ctx_r[end_slot].cfg.mode;
  assign end_profile = slot_ctx_r[end_slot].cfg.profile;
  assign end_latch_payload = slot_latch_r[end_slot];

  always_comb begin
    ev_common = '0;
    ev_common.ch = slot_ch_r[end_slot];
    ev_common.gen = end_gen;
    ev_common.band = end_band;
    ev_common.slot = end_nco_slot;
    ev_common.mode = end_mode;
    ev_common.profile = end_profile;
    ev_common.reason = STOP_NONE;

    ev_dump = ev_common;
    ev_dump.kind = EV_DUMP;
    ev_dump.epoch = end_epoch;
    ev_dump.payload = end_dump_acc;
    if (end_offset == '1) begin
      ev_dump.sample = {slot_next_block_r[end_slot], {BLOCK_SHIFT{1'b0}}};
      ev_dump.apply_block = slot_apply_next_r[end_slot];
    end else begin
      ev_dump.sample = {slot_block_r[end_slot], end_offset + 1'b1};
      ev_dump.apply_block = slot_apply_same_r[end_slot];
    end

    ev_latch = ev_common;
    ev_latch.kind = EV_LATCH;
    ev_latch.epoch = end_latch_payload.epoch;
    ev_latch.payload = {{LATCH_PAD_W{1'b0}}, end_latch_payload};
    ev_latch.sample = {slot_block_r[end_slot], end_offset};
  end

  // Event queue with commit at block end
  assign ev_pop = o_ev_valid && i_ev_ready;
  assign ev_rd_nxt = ev_rd_r + ev_ptr_t'(ev_pop);

  always_comb begin
    ev_wr_nxt = ev_wr_r + ev_ptr_t'(ev_push_count);
    ev_commit_nxt = ev_commit_r;
    if (block_end) begin
      if (slot_abandon_r[end_slot]) begin
        ev_wr_nxt = ev_commit_r;
      end else begin
        ev_commit_nxt = ev_wr_nxt;
      end
    end
  end

  always_comb begin
    ev_reserved_nxt = ev_reserved_r;
    if (start) begin
      ev_reserved_nxt = ev_reserved_nxt + EV_PTR_W'(EVENTS_PER_BLOCK);
    end
    ev_reserved_nxt = ev_reserved_nxt - EV_PTR_W'(ev_push_count);
    if (block_end) begin
      ev_reserved_nxt = ev_reserved_nxt - EV_PTR_W'(EVENTS_PER_BLOCK) + EV_PTR_W'(end_pushed);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_wr_r <= '0;
      ev_commit_r <= '0;
      ev_rd_r <= '0;
      ev_reserved_r <= '0;
    end else begin
      ev_wr_r <= ev_wr_nxt;
      ev_commit_r <= ev_commit_nxt;
      ev_rd_r <= ev_rd_nxt;
      ev_reserved_r <= ev_reserved_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_latch) begin
      ev_q_r[ev_wr_r[EV_IDX_W-1:0]] <= ev_latch;
    end
    if (push_dump) begin
      ev_q_r[ev_wr_r[EV_IDX_W-1:0]+EV_IDX_W'(push_latch)] <= ev_dump;
    end
  end

  assign o_ev_valid = (ev_rd_r != ev_commit_r);
  assign o_ev = ev_q_r[ev_rd_r[EV_IDX_W-1:0]];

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
      for (int slot = 0; slot < NUM_SLOTS_LANE; slot++) begin
        slot_pushed_r[slot]  <= '0;
        slot_ev_left_r[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS_LANE; slot++) begin
        if (ev_pop && slot_ev_left_r[slot] != '0) begin
          slot_ev_left_r[slot] <= slot_ev_left_r[slot] - 1'b1;
        end
      end

      if (disp_fire) begin
        disp_slot_r <= !disp_slot_r;
        slot_valid_r[disp_slot_r] <= 1'b1;
        slot_fetched_r[disp_slot_r] <= 1'b0;
        slot_started_r[disp_slot_r] <= 1'b0;
        slot_done_r[disp_slot_r] <= 1'b0;
        slot_abandon_r[disp_slot_r] <= 1'b0;
        slot_dumped_r[disp_slot_r] <= 1'b0;
        slot_tic_hit_r[disp_slot_r] <= 1'b0;
        slot_pushed_r[disp_slot_r] <= '0;
        slot_ev_left_r[disp_slot_r] <= '0;
      end

      if (req_load && rd_word_r == WORD_IDX_W'(BLOCK_WORDS - 1)) begin
        slot_fetched_r[rd_slot_r] <= 1'b1;
      end

      if (req_accept && req_late) begin
        slot_abandon_r[req_slot_r] <= 1'b1;
      end

      if (start) begin
        slot_started_r[run_slot_r] <= 1'b1;
        slot_tic_hit_r[run_slot_r] <= start_tic.valid && (start_tic.sample[SAMPLE_IDX_W-1:BLOCK_SHIFT] == slot_block_r[run_slot_r]);
      end

      if (push_dump) begin
        slot_dumped_r[end_slot] <= 1'b1;
      end

      if (ev_push) begin
        slot_pushed_r[end_slot] <= end_pushed;
      end

      if (block_end) begin
        slot_done_r[end_slot] <= 1'b1;
        slot_ev_left_r[end_slot] <= ev_commit_nxt - ev_rd_nxt;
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
      slot_tic_offset_r[run_slot_r] <= start_tic.sample[BLOCK_SHIFT-1:0];
      slot_tic_num_r[run_slot_r] <= start_tic.num;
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
      slot_ctx_r[acc_save_slot_r].acc <= dp_acc;
    end

    if (push_dump) begin
      slot_gate_block_r[end_slot] <= ev_dump.apply_block;
    end
  end

  // Write-back once every event of the block has left
  assign o_wb_valid = slot_valid_r[wb_slot_r] && slot_done_r[wb_slot_r] && (slot_ev_left_r[wb_slot_r] == '0);
  assign wb_fire = o_wb_valid && i_wb_ready;
  always_comb begin
    wb_ctx = slot_ctx_r[wb_slot_r];
    if (acc_save_r && acc_save_slot_r == wb_slot_r) wb_ctx.acc = dp_acc;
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
  logic [NUM_SLOTS_LANE-1:0] chk_late_read_r;
  logic [NUM_SLOTS_LANE-1:0] chk_wrapped_r;
  sidx_t chk_last_sample_r;
  logic chk_last_dump_r;
  logic chk_have_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_late_read_r  <= '0;
      chk_wrapped_r    <= '0;
      chk_have_event_r <= 1'b0;
    end else begin
      if (disp_fire) begin
        chk_late_read_r[disp_slot_r] <= 1'b0;
        chk_wrapped_r[disp_slot_r]   <= 1'b0;
      end
      if (req_accept && (i_writer_block[band_index(
              req_band_r
          )] - slot_block_r[req_slot_r] >= block_t'(RING_BLOCKS))) begin
        chk_late_read_r[req_slot_r] <= 1'b1;
      end
      if (issue && dp_wrap) begin
        chk_wrapped_r[run_slot_r] <= 1'b1;
      end
      if (end_valid && end_first) begin
        chk_have_event_r <= 1'b0;
      end
      if (ev_push) begin
        chk_have_event_r  <= 1'b1;
        chk_last_sample_r <= push_dump ? ev_dump.sample : ev_latch.sample;
        chk_last_dump_r   <= push_dump;
      end
    end
  end

  property p_sample_per_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) running_r |-> issue;
  endproperty
  a_sample_per_cycle :
  assert property (p_sample_per_cycle)
  else $error("lane %0d: no ring word for a running block", LANE);

  property p_one_epoch;
    @(posedge i_clk) disable iff (!i_rst_n) issue && dp_wrap |-> !chk_wrapped_r[run_slot_r];
  endproperty
  a_one_epoch :
  assert property (p_one_epoch)
  else $error("lane %0d: two epochs in one block", LANE);

  property p_event_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      ev_push && chk_have_event_r && !(end_valid && end_first) |->
      (push_latch ? (ev_latch.sample > chk_last_sample_r || (ev_latch.sample == chk_last_sample_r && chk_last_dump_r))
                  : ev_dump.sample > chk_last_sample_r);
  endproperty
  a_event_order :
  assert property (p_event_order)
  else $error("lane %0d: events out of sample order", LANE);

  property p_no_late_word;
    @(posedge i_clk) disable iff (!i_rst_n) o_wb_valid && !o_wb.abandoned |-> !chk_late_read_r[wb_slot_r];
  endproperty
  a_no_late_word :
  assert property (p_no_late_word)
  else $error("lane %0d: block used a ring word read after the writer reached it", LANE);

  property p_acc_save_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
        acc_save_r |-> !(disp_fire && disp_slot_r == acc_save_slot_r) &&
        !(start && run_slot_r == acc_save_slot_r);
  endproperty
  a_acc_save_alone :
  assert property (p_acc_save_alone)
  else $error("lane %0d: slot reused while its accumulators are saved", LANE);

  property p_ev_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) ev_push |-> (ev_wr_r - ev_rd_r) + ev_ptr_t'(ev_push_count) <= ev_ptr_t'(EV_DEPTH);
  endproperty
  a_ev_no_overflow :
  assert property (p_ev_no_overflow)
  else $error("lane %0d: event queue overflow", LANE);

  property p_buf_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) ret_push |-> buf_count_r < buf_cnt_t'(BUF_DEPTH) || buf_pop;
  endproperty
  a_buf_no_overflow :
  assert property (p_buf_no_overflow)
  else $error("lane %0d: word buffer overflow", LANE);

  property p_dispatch_complete;
    @(posedge i_clk) disable iff (!i_rst_n) disp_fire |-> i_disp.block < i_writer_block[band_index(
        i_disp.ctx.cfg.band
    )];
  endproperty
  a_dispatch_complete :
  assert property (p_dispatch_complete)
  else $error("lane %0d: dispatch of an incomplete block", LANE);

  property p_ev_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
        o_ev
    );
  endproperty
  a_ev_stable :
  assert property (p_ev_stable)
  else $error("lane %0d: event changed before it was taken", LANE);

  property p_wb_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
        o_wb
    );
  endproperty
  a_wb_stable :
  assert property (p_wb_stable)
  else $error("lane %0d: write-back changed before it was taken", LANE);

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_ring_checks
    property p_rd_stable;
      @(posedge i_clk) disable iff (!i_rst_n) o_rd_valid[band] && !i_rd_ready[band] |=> o_rd_valid[band] && $stable(
          o_rd_addr[band]
      );
    endproperty
    a_rd_stable :
    assert property (p_rd_stable)
    else $error("lane %0d: ring request dropped or changed before acceptance", LANE);

    property p_rd_latency;
      @(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid[band] == (ret_push && band_index(
          ret_band_r[RING_RD_LATENCY-1]
      ) == band);
    endproperty
    a_rd_latency :
    assert property (p_rd_latency)
    else $error("lane %0d: ring data not at the fixed read latency", LANE);
  end
`endif

endmodule
