// Acquisition front: snapshot capture, per-slot readback and baseband buffer
//
// A capture writes one band's samples to system memory. A search then reads
// the snapshot back once per slot of the mask, mixes it with the slot word
// latched at the search start, resamples it into a free half of the baseband
// RAM and offers the slot to the correlator, which reads the half in 1 ms
// blocks. With two halves the next slot is resampled while one is searched.
module jsh_acq_front
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Sample inputs and slot tables
    input logic      [NUM_BANDS-1:0]            i_tap_valid,
    input sample_t   [NUM_BANDS-1:0]            i_tap_sample,
    input logic      [NUM_BANDS-1:0]            i_tap_flag,
    input sidx_t     [NUM_BANDS-1:0]            i_tap_index,
    input sidx_t     [NUM_BANDS-1:0]            i_sample_index,
    input logic      [NUM_BANDS-1:0][GEN_W-1:0] i_timebase_gen,
    input slot_cfg_t [NUM_BANDS-1:0]            i_slot_cfg,

    // Capture write source
    output logic                      o_aw_valid,
    output axi_req_t                  o_aw,
    input  logic                      i_aw_ready,
    output logic                      o_w_valid,
    output logic     [AXI_DATA_W-1:0] o_w_data,
    output logic                      o_w_last,
    input  logic                      i_w_ready,
    input  logic                      i_b_valid,
    input  logic     [           1:0] i_b_resp,

    // Readback
    output logic                      o_ar_valid,
    output axi_req_t                  o_ar,
    input  logic                      i_ar_ready,
    input  logic                      i_r_valid,
    input  logic     [AXI_DATA_W-1:0] i_r_data,
    input  logic                      i_r_last,
    input  logic     [           1:0] i_r_resp,
    output logic                      o_r_ready,

    // Correlator
    output logic            o_corr_start,
    output acq_search_cfg_t o_corr_cfg,
    input  logic            i_corr_done,
    input  logic            i_corr_error,
    output logic            o_slot_valid,
    output acq_slot_t       o_slot,
    input  logic            i_slot_ready,
    input  logic            i_slot_release,
    input  logic            i_bb_req_valid,
    input  acq_bb_req_t     i_bb_req,
    output logic            o_bb_req_ready,
    output logic            o_bb_valid,
    output bb_sample_t      o_bb_sample,
    output logic            o_bb_last,

    output logic o_irq_done,
    output logic o_irq_error
);

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_WALK  = 2'd1,
    PHASE_TABLE = 2'd2,
    PHASE_RUN   = 2'd3
  } phase_e;

  // Registers
  logic                             cap_start;
  cap_cmd_t                         cap_cmd;
  logic                             cap_abort;
  logic                             srch_start;
  acq_search_cfg_t                  srch_cfg;
  acq_front_cfg_t                   front_cfg;
  cap_state_e                       cap_state;
  logic                             cap_draining;
  logic                             cap_waiting;
  cap_cause_e                       cap_cause;
  logic            [REG_DATA_W-1:0] cap_count;
  srch_state_e                      srch_state_r;
  srch_cause_e                      srch_cause_r;
  logic                             srch_draining;

  jsh_acq_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg_req      (i_reg_req),
      .o_reg_rsp      (o_reg_rsp),
      .i_sample_index (i_sample_index),
      .i_cap_state    (cap_state),
      .i_cap_draining (cap_draining),
      .i_cap_waiting  (cap_waiting),
      .i_cap_cause    (cap_cause),
      .i_cap_count    (cap_count),
      .i_srch_state   (srch_state_r),
      .i_srch_cause   (srch_cause_r),
      .i_srch_draining(srch_draining),
      .o_cap_start    (cap_start),
      .o_cap_cmd      (cap_cmd),
      .o_cap_abort    (cap_abort),
      .o_srch_start   (srch_start),
      .o_srch_cfg     (srch_cfg),
      .o_front_cfg    (front_cfg)
  );

  // Capture
  logic cap_irq_done;
  logic cap_irq_error;

  jsh_acq_capture u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (cap_start),
      .i_cmd         (cap_cmd),
      .i_abort       (cap_abort),
      .i_tap_valid   (i_tap_valid),
      .i_tap_sample  (i_tap_sample),
      .i_tap_flag    (i_tap_flag),
      .i_tap_index   (i_tap_index),
      .i_timebase_gen(i_timebase_gen),
      .o_aw_valid    (o_aw_valid),
      .o_aw          (o_aw),
      .i_aw_ready    (i_aw_ready),
      .o_w_valid     (o_w_valid),
      .o_w_data      (o_w_data),
      .o_w_last      (o_w_last),
      .i_w_ready     (i_w_ready),
      .i_b_valid     (i_b_valid),
      .i_b_resp      (i_b_resp),
      .o_state       (cap_state),
      .o_draining    (cap_draining),
      .o_waiting     (cap_waiting),
      .o_cause       (cap_cause),
      .o_count       (cap_count),
      .o_irq_done    (cap_irq_done),
      .o_irq_error   (cap_irq_error)
  );

  // Slot pipeline
  logic                                     rb_valid;
  logic                                     rb_first;
  sample_t     [ ACQ_LANES-1:0]             rb_samples;
  logic        [ ACQ_LANES-1:0]             rb_mask;
  logic                                     rb_read_error;
  logic                                     mix_valid;
  logic                                     mix_first;
  mix_sample_t [ ACQ_LANES-1:0]             mixed;
  logic                                     rs_valid;
  logic        [ BB_ADDR_W-1:0]             rs_index;
  bb_sample_t                               rs_sample;

  // Slot words, latched at the search start
  phase_e                                   phase_r;
  logic        [    FREQ_W-1:0]             walk_word_r;
  logic        [    FREQ_W-1:0]             spacing_r;
  logic signed [  SLOT_NUM_W:0]             walk_count_r;
  logic signed [  SLOT_NUM_W:0]             first_slot_r;
  logic        [SLOT_IDX_W-1:0]             table_index_r;
  logic        [ NUM_SLOTS-1:0][FREQ_W-1:0] word_table_r;
  slot_cfg_t                                band_slots;

  // The chip rate of the slot table is for tracking only
  logic                                     unused_chip_rate;
  assign unused_chip_rate = ^band_slots.chip_rate;

  always_comb begin
    band_slots = i_slot_cfg[0];
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (front_cfg.band == BAND_W'(band)) begin
        band_slots = i_slot_cfg[band];
      end
    end
  end

  // Slot handling
  logic [NUM_SLOTS-1:0] remaining_r;
  logic [SLOT_IDX_W-1:0] next_slot;
  logic next_last;
  logic fill_active_r;
  acq_slot_t fill_r;
  logic next_half_r;
  logic ready_valid_r;
  acq_slot_t ready_r;
  logic held_r;
  logic held_half_r;
  logic corr_done_r;
  logic corr_error_r;
  logic read_error_r;
  logic fill_start;
  logic slot_fire;
  logic half_free;
  logic pipe_idle;
  logic rb_idle;
  logic mix_busy;
  logic rs_busy;
  logic rs_done;
  logic search_end;
  logic split;
  logic [FREQ_W-1:0] slot_word_r;
  logic rb_run_r;
  logic rs_clipped;
  logic [CLIPPED_W-1:0] clipped_r;
  logic [CLIPPED_W-1:0] clipped_sum;

  // Clipped outputs of the slot being resampled, the last one included
  assign clipped_sum = clipped_r + CLIPPED_W'(rs_valid && fill_active_r && rs_clipped);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || fill_start) begin
      clipped_r <= '0;
    end else begin
      clipped_r <= clipped_sum;
    end
  end

  always_comb begin
    next_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (remaining_r[slot]) begin
        next_slot = SLOT_IDX_W'(slot);
      end
    end
    next_last = ((remaining_r & (remaining_r - 1'b1)) == '0);
  end

  logic [FREQ_W-1:0] next_word;

  always_comb begin
    next_word = word_table_r[0];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (next_slot == SLOT_IDX_W'(slot)) begin
        next_word = word_table_r[slot];
      end
    end
  end

  assign split = (int'(front_cfg.ms) <= ACQ_HALF_MS);
  assign half_free = !(fill_active_r && (fill_r.half == next_half_r)) &&
      !(ready_valid_r && (ready_r.half == next_half_r)) && !(held_r && (held_half_r == next_half_r));
  assign pipe_idle = rb_idle && !mix_busy && !rs_busy;
  assign fill_start = (phase_r == PHASE_RUN) && (remaining_r != '0) && !fill_active_r && !ready_valid_r &&
      !corr_error_r && half_free && pipe_idle;
  assign slot_fire = o_slot_valid && i_slot_ready;
  assign search_end = (phase_r == PHASE_RUN) && (corr_done_r || corr_error_r) && !fill_active_r && pipe_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      walk_word_r <= '0;
      spacing_r <= '0;
      walk_count_r <= '0;
      first_slot_r <= '0;
      table_index_r <= '0;
      word_table_r <= '0;
    end else begin
      unique case (phase_r)
        PHASE_IDLE: begin
          if (srch_start) begin
            phase_r <= PHASE_WALK;
            walk_word_r <= band_slots.base;
            spacing_r <= band_slots.spacing;
            first_slot_r <= (SLOT_NUM_W + 1)'(band_slots.first_slot);
            walk_count_r <= '0;
            table_index_r <= '0;
          end
        end
        PHASE_WALK: begin
          if (walk_count_r == first_slot_r) begin
            phase_r <= PHASE_TABLE;
          end else if (first_slot_r < 0) begin
            walk_word_r  <= walk_word_r - spacing_r;
            walk_count_r <= walk_count_r - 1'b1;
          end else begin
            walk_word_r  <= walk_word_r + spacing_r;
            walk_count_r <= walk_count_r + 1'b1;
          end
        end
        PHASE_TABLE: begin
          word_table_r[table_index_r] <= walk_word_r;
          walk_word_r <= walk_word_r + spacing_r;
          table_index_r <= table_index_r + 1'b1;
          if (int'(table_index_r) == NUM_SLOTS - 1) begin
            phase_r <= PHASE_RUN;
          end
        end
        PHASE_RUN: begin
          if (search_end) begin
            phase_r <= PHASE_IDLE;
          end
        end
        default: phase_r <= PHASE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= '0;
      fill_active_r <= 1'b0;
      fill_r <= '0;
      next_half_r <= 1'b0;
      ready_valid_r <= 1'b0;
      ready_r <= '0;
      held_r <= 1'b0;
      held_half_r <= 1'b0;
      slot_word_r <= '0;
      rb_run_r <= 1'b0;
    end else begin
      if (srch_start) begin
        remaining_r <= srch_cfg.slot_mask;
        next_half_r <= 1'b0;
        ready_valid_r <= 1'b0;
        held_r <= 1'b0;
      end
      if (fill_start) begin
        fill_active_r <= 1'b1;
        fill_r <= '{
            slot: next_slot,
            half: next_half_r,
            num_blocks: front_cfg.ms,
            last: next_last,
            clipped: '0
        };
        remaining_r[next_slot] <= 1'b0;
        next_half_r <= split && !next_half_r;
        slot_word_r <= next_word;
        rb_run_r <= 1'b1;
      end
      if (rs_done) begin
        fill_active_r <= 1'b0;
        rb_run_r <= 1'b0;
        ready_valid_r <= 1'b1;
        ready_r <= fill_r;
        ready_r.clipped <= clipped_sum;
      end
      if (slot_fire) begin
        ready_valid_r <= 1'b0;
        held_r <= 1'b1;
        held_half_r <= ready_r.half;
      end else if (i_slot_release) begin
        held_r <= 1'b0;
      end
      if (search_end) begin
        ready_valid_r <= 1'b0;
        held_r <= 1'b0;
        remaining_r <= '0;
      end
    end
  end

  assign o_slot_valid = i_rst_n && ready_valid_r && !corr_error_r && (phase_r == PHASE_RUN);
  assign o_slot = ready_r;

  // Search status
  logic corr_start_r;
  logic srch_irq_done_r;
  logic srch_irq_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srch_state_r <= SRCH_IDLE;
      srch_cause_r <= SRCH_CAUSE_NONE;
      corr_done_r <= 1'b0;
      corr_error_r <= 1'b0;
      read_error_r <= 1'b0;
      corr_start_r <= 1'b0;
      srch_irq_done_r <= 1'b0;
      srch_irq_error_r <= 1'b0;
    end else begin
      corr_start_r <= (phase_r == PHASE_TABLE) && (int'(table_index_r) == NUM_SLOTS - 1);
      srch_irq_done_r <= 1'b0;
      srch_irq_error_r <= 1'b0;
      if (srch_start) begin
        srch_state_r <= SRCH_RUNNING;
        srch_cause_r <= SRCH_CAUSE_NONE;
        corr_done_r  <= 1'b0;
        corr_error_r <= 1'b0;
        read_error_r <= 1'b0;
      end else if (search_end) begin
        if (corr_error_r) begin
          srch_state_r <= SRCH_ABORTED;
          srch_cause_r <= SRCH_CAUSE_WRITE;
          srch_irq_error_r <= 1'b1;
        end else if (read_error_r) begin
          srch_state_r <= SRCH_ABORTED;
          srch_cause_r <= SRCH_CAUSE_READ;
          srch_irq_error_r <= 1'b1;
        end else begin
          srch_state_r <= SRCH_DONE;
          srch_irq_done_r <= 1'b1;
        end
      end else if (phase_r == PHASE_RUN) begin
        corr_done_r  <= corr_done_r || i_corr_done;
        corr_error_r <= corr_error_r || i_corr_error;
        read_error_r <= read_error_r || rb_read_error;
      end
    end
  end

  assign srch_draining = (phase_r == PHASE_RUN) && corr_error_r;
  assign o_corr_start = i_rst_n && corr_start_r;
  assign o_corr_cfg = srch_cfg;
  assign o_irq_done = cap_irq_done || srch_irq_done_r;
  assign o_irq_error = cap_irq_error || srch_irq_error_r;

  // Readback, mixer and resampler

  jsh_acq_readback u_readback (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (fill_start),
      .i_run       (rb_run_r),
      .i_addr      (front_cfg.addr),
      .i_len       (front_cfg.len),
      .o_ar_valid  (o_ar_valid),
      .o_ar        (o_ar),
      .i_ar_ready  (i_ar_ready),
      .i_r_valid   (i_r_valid),
      .i_r_data    (i_r_data),
      .i_r_last    (i_r_last),
      .i_r_resp    (i_r_resp),
      .o_r_ready   (o_r_ready),
      .o_valid     (rb_valid),
      .o_first     (rb_first),
      .o_samples   (rb_samples),
      .o_mask      (rb_mask),
      .o_idle      (rb_idle),
      .o_read_error(rb_read_error)
  );

  jsh_acq_mixer u_mixer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_word   (slot_word_r),
      .i_valid  (rb_valid),
      .i_first  (rb_first),
      .i_samples(rb_samples),
      .i_mask   (rb_mask),
      .o_valid  (mix_valid),
      .o_first  (mix_first),
      .o_mixed  (mixed),
      .o_busy   (mix_busy)
  );

  jsh_acq_resampler u_resampler (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rate  (front_cfg.rate),
      .i_shift (front_cfg.shift),
      .i_count (BB_ADDR_W'(front_cfg.ms) * BB_ADDR_W'(FFT_N)),
      .i_valid (mix_valid),
      .i_first (mix_first),
      .i_mixed (mixed),
      .o_valid (rs_valid),
      .o_index (rs_index),
      .o_sample(rs_sample),
      .o_clipped(rs_clipped),
      .o_done  (rs_done),
      .o_busy  (rs_busy)
  );

  jsh_acq_bb_ram u_bb_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (rs_valid && fill_active_r),
      .i_wr_half  (fill_r.half),
      .i_wr_index (rs_index),
      .i_wr_sample(rs_sample),
      .i_req_valid(i_bb_req_valid),
      .i_req      (i_bb_req),
      .o_req_ready(o_bb_req_ready),
      .o_valid    (o_bb_valid),
      .o_sample   (o_bb_sample),
      .o_last     (o_bb_last)
  );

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

  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_slot_valid && !i_slot_ready |=> $stable(
      o_slot
  ));

  a_release_when_held :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_slot_release |-> held_r || slot_fire);

  a_take_after_release :
  assert property (@(posedge i_clk) disable iff (!reset_done) slot_fire |-> !held_r || i_slot_release);

  a_request_of_held_half :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    i_bb_req_valid |-> held_r && (i_bb_req.half == held_half_r));

  a_fill_half_free :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    fill_active_r && held_r |-> split && (fill_r.half != held_half_r));

  a_no_capture_during_search :
  assert property (@(posedge i_clk) disable iff (!reset_done) !(cap_start && (phase_r != PHASE_IDLE)));

  // No block of the half being filled is read (formal/acq_pingpong)
  a_fill_half_unread :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    !(fill_active_r && u_bb_ram.active_r && (u_bb_ram.cur_r.half == fill_r.half)));
`endif

endmodule
