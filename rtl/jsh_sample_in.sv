// Sample input of one band: ADC crossing, sample index, time base and ring
//
// The ADC side pushes raw codes into an async FIFO, or counts the sample when
// the FIFO is full and sends the count along with the next sample. The core
// side pops at most one sample every four cycles, advances the band's sample
// index by that count, formats the codes and feeds the marker output. Four
// cycles later the sample enters the pulse blanker, and when it leaves the
// blanker's delay line it goes to the AGC and through the CW notch cascade to
// the acquisition tap and the ring. Every overrun and ADC reset tells the
// scheduler to stop the band, and the first of a run of them steps the
// time-base generation.
module jsh_sample_in
  import jsh_pkg::*;
#(
    parameter int BAND = 0,
    // These shadow the package values on purpose, so a proof can shrink the ring
    /* verilator lint_off VARHIDDEN */
    parameter int RING_SAMPLES = jsh_pkg::RING_SAMPLES,
    parameter int BLOCK_SAMPLES = jsh_pkg::BLOCK_SAMPLES,
    /* verilator lint_on VARHIDDEN */
    parameter int FIFO_DEPTH = 8,
    localparam int RING_ADDR_W = $clog2(RING_SAMPLES / SAMPLES_PER_WORD)
) (
    // ADC side
    input logic             i_adc_clk,
    input logic             i_adc_rst_n,
    input logic             i_adc_valid,
    input logic [ADC_W-1:0] i_adc_i,
    input logic [ADC_W-1:0] i_adc_q,
    input logic             i_cal_marker,

    // Core side
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    input  logic [NUM_LANES-1:0]                  i_rd_valid,
    input  logic [NUM_LANES-1:0][RING_ADDR_W-1:0] i_rd_addr,
    output logic [NUM_LANES-1:0]                  o_rd_ready,
    output logic [NUM_LANES-1:0]                  o_rd_data_valid,
    output logic [NUM_LANES-1:0][RING_WORD_W-1:0] o_rd_data,
    output logic [NUM_LANES-1:0][SAMPLES_PER_WORD-1:0] o_rd_flags,

    output block_t             o_writer_block,
    output sidx_t              o_sample_index,
    output logic   [GEN_W-1:0] o_timebase_gen,
    output logic               o_input_lost,
    output logic               o_timebase_irq,
    output logic               o_adc_in_reset,

    output logic    o_tap_valid,
    output sample_t o_tap_sample,
    output sidx_t   o_tap_index,
    output logic    o_tap_flag,

    output logic  o_marker_valid,
    output sidx_t o_marker_index,

    // CW notch
    input  logic  i_cal_active,
    input  sidx_t i_cal_start,
    input  sidx_t i_cal_end,
    output logic  o_notch_irq,
    output logic  o_tap_notched,

    // Pulse blanker
    output logic       o_blank_irq
);

  localparam int DROP_W = 16;
  localparam int TOTAL_W = 32;
  localparam int AGC_W = 32;
  localparam int QUEUE_DEPTH = 4;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int BLANKER_DELAY = 4;
  localparam int LEAVE_AHEAD = 3;
  localparam int AHEAD_W = 2;
  localparam int CLEAN_W = $clog2(RING_SAMPLES + 1);
  localparam logic [CLEAN_W-1:0] CLEAN_FULL = CLEAN_W'(RING_SAMPLES);

  typedef struct packed {
    logic [DROP_W-1:0] dropped;
    logic              marker;
    logic [ADC_W-1:0]  q;
    logic [ADC_W-1:0]  i;
  } adc_word_t;

  localparam int ADC_WORD_W = $bits(adc_word_t);

  // ADC domain
  logic                                  adc_rst_n_r;
  logic                                  fifo_wr_rst_n;
  logic                                  adc_open;
  logic      [    DROP_W-1:0]            drop_count_r;
  logic                                  fifo_wr_valid;
  logic                                  fifo_wr_ready;
  logic                                  fifo_wr_flush;
  adc_word_t                             fifo_wr_data;

  // Core domain
  logic                                  core_live_r;
  logic                                  fifo_rd_flush;
  logic                                  flush_seen_r;
  logic                                  adc_live_core;
  logic                                  adc_reset_seen;
  logic                                  fifo_rd_valid;
  logic                                  fifo_rd_ready;
  adc_word_t                             fifo_rd_data;
  logic      [   LEVEL_W-1:0]            queue_level;
  logic      [           3:0]            reserved_r;
  logic      [           3:0]            pop_need;
  logic      [           3:0]            ring_need;
  logic      [   AHEAD_W-1:0]            ahead_r;
  logic                                  room;
  logic                                  pop;
  logic      [           1:0]            pop_wait_r;
  logic                                  break_pending_r;
  logic                                  a_break_r;
  logic                                  b_break_r;

  logic                                  a_valid_r;
  adc_word_t                             a_word_r;
  logic                                  a_gap;
  logic                                  b_valid_r;
  sample_t                               b_sample_r;
  sidx_t                                 b_index_r;
  logic                                  b_gap_r;
  logic                                  b_marker_r;
  logic      [    DROP_W-1:0]            b_dropped_r;
  sidx_t                                 index_r;
  code_t                                 code_i;
  code_t                                 code_q;

  // Blanker
  logic      [BLANKER_DELAY:1]           delay_valid_r;
  sample_t                               delay_sample_r;
  sidx_t                                 delay_index_r;
  logic                                  delay_gap_r;
  logic                                  delay_break_r;
  logic      [LEAVE_AHEAD-1:0][1:0]      leave_need;
  logic                                  line_enter;
  logic                                  blank_valid;
  sample_t                               blank_sample;
  sidx_t                                 blank_index;
  logic                                  blank_gap;
  logic                                  blank_break;
  logic                                  blank_bypass;
  logic                                  blank_flag;
  blank_cfg_t                            blank_staged;
  logic                                  blank_enabled;
  logic                                  blank_pending_enable;
  logic      [BLANK_MEAN_W-1:0]          blank_level;
  logic      [          31:0]            blank_count;
  logic      [          31:0]            blank_pulses;
  logic      [           3:0]            blank_status;

  // Cascade
  logic                                  ring_valid;
  sample_t                               ring_sample;
  sidx_t                                 ring_index;
  logic                                  ring_gap;
  logic                                  ring_flag;
  logic                                  ring_notched;
  logic                                  notch_take;
  logic                                  notch_mapped;
  logic      [REG_DATA_W-1:0]            notch_rdata;
  cmd_result_e                           notch_refusal;
  logic                                  commit_take;
  sidx_t                                 commit_at;

  logic      [     GEN_W-1:0]            gen_r;
  logic      [   CLEAN_W-1:0]            clean_run_r;
  logic                                  time_break;
  logic                                  break_start;
  logic                                  lost_r;
  logic                                  gen_step_r;
  logic                                  overrun_r;
  logic      [   TOTAL_W-1:0]            total_dropped_r;
  logic      [     TOTAL_W:0]            total_sum;

  logic      [           1:0]            width_m1;
  logic      [           1:0]            enc;
  logic      [     AGC_W-1:0]            agc_window;
  logic      [           3:0][AGC_W-1:0] agc_counts_i;
  logic      [           3:0][AGC_W-1:0] agc_counts_q;
  logic                                  clear_overrun;

  // ADC reset, registered once. The port and the copy together hold the
  // FIFO's write side, from the first edge at which the port reads low, even
  // if the copy still has its power-up value, until one edge after the port
  // rises. Only the copy resets the write side's synchronizers, because the
  // port must reach no flop that carries a crossing bound.
  always_ff @(posedge i_adc_clk) begin
    adc_rst_n_r <= i_adc_rst_n;
  end

  assign fifo_wr_rst_n = i_adc_rst_n && adc_rst_n_r;

  // ADC side. The FIFO holds its write side while either side is in reset or
  // flushing, and a sample refused then is dropped uncounted. Only a full
  // FIFO counts as an overrun.
  assign adc_open = !fifo_wr_flush;
  assign fifo_wr_valid = i_adc_valid && adc_open;
  assign fifo_wr_data = '{dropped: drop_count_r, marker: i_cal_marker, q: i_adc_q, i: i_adc_i};

  always_ff @(posedge i_adc_clk) begin
    if (!adc_open) begin
      drop_count_r <= '0;
    end else if (fifo_wr_valid) begin
      if (fifo_wr_ready) begin
        drop_count_r <= '0;
      end else if (drop_count_r != '1) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  jsh_async_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ADC_WORD_W)
  ) u_fifo (
      .i_wclk       (i_adc_clk),
      .i_wrst_n     (fifo_wr_rst_n),
      .i_wsync_rst_n(adc_rst_n_r),
      .i_wvalid     (fifo_wr_valid),
      .i_wdata      (fifo_wr_data),
      .o_wready     (fifo_wr_ready),
      // Only the ready and flush levels are used
      /* verilator lint_off PINCONNECTEMPTY */
      .o_wfull      (),
      .o_wflush     (fifo_wr_flush),
      .i_rclk       (i_clk),
      .i_rrst_n     (i_rst_n),
      .o_rvalid     (fifo_rd_valid),
      .o_rdata      (fifo_rd_data),
      .i_rready     (fifo_rd_ready),
      .o_rempty     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rflush     (fifo_rd_flush)
  );

  // Core side liveness
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_live_r <= 1'b0;
    end else begin
      core_live_r <= 1'b1;
    end
  end

  // An ADC reset of any length runs a flush of the FIFO, which the read side
  // sees as a rising flush level. The level starts high after a core reset,
  // so a core reset alone raises no event.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_seen_r <= 1'b1;
    end else begin
      flush_seen_r <= fifo_rd_flush;
    end
  end

  assign adc_reset_seen = fifo_rd_flush && !flush_seen_r;

  // The status level is the ADC reset itself, not the flush that follows a
  // core reset
  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_adc_live_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (adc_rst_n_r),
      .o_data (adc_live_core)
  );

  assign o_adc_in_reset = !adc_live_core;

  // Pop only with room in the ring queue for every sample that will reach
  // it. A pop moves the blanker's delay line by one place when its sample
  // enters, so it reserves the entries of the sample that it pushes out (one
  // for a gap and one for the last sample of a word). Counting the samples
  // in the line instead would hold more than the queue, and the line only
  // moves on a pop. ahead_r counts the samples popped that have not yet
  // entered the line, each of which pushes out one more.
  assign a_gap = (a_word_r.dropped != '0);
  // Never more than two samples are ahead of a pop, which the assertions
  // check, so the fourth select reserves the most a sample can need
  assign pop_need = (ahead_r < AHEAD_W'(LEAVE_AHEAD)) ? 4'(leave_need[ahead_r]) : 4'd2;
  assign ring_need = (ring_gap ? 4'd1 : 4'd0) + ((ring_index[2:0] == 3'd7) ? 4'd1 : 4'd0);
  assign room = (4'(queue_level) + reserved_r + pop_need) <= 4'(QUEUE_DEPTH);
  assign fifo_rd_ready = core_live_r && room && (pop_wait_r == '0);
  assign pop = fifo_rd_valid && fifo_rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      pop_wait_r <= '0;
      ahead_r <= '0;
    end else begin
      reserved_r <= reserved_r + (pop ? pop_need : 4'd0) - (ring_valid ? ring_need : 4'd0);
      pop_wait_r <= pop ? 2'(NOTCH_SLOT_CYCLES - 1) : pop_wait_r - 2'(pop_wait_r != '0);
      ahead_r <= ahead_r + AHEAD_W'(pop) - AHEAD_W'(line_enter);
    end
  end

  // The first sample popped after the flush of an ADC reset starts a blanker
  // segment and the cascade from cleared sections
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_break_r <= 1'b0;
      break_pending_r <= 1'b0;
    end else begin
      a_valid_r <= pop;
      if (pop) begin
        a_break_r <= break_pending_r;
      end
      if (adc_reset_seen) begin
        break_pending_r <= 1'b1;
      end else if (pop) begin
        break_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      a_word_r <= fifo_rd_data;
    end
  end

  // Format and stamp
  jsh_sample_fmt u_fmt_i (
      .i_raw     (a_word_r.i),
      .i_width_m1(width_m1),
      .i_enc     (enc),
      .o_code    (code_i)
  );

  jsh_sample_fmt u_fmt_q (
      .i_raw     (a_word_r.q),
      .i_width_m1(width_m1),
      .i_enc     (enc),
      .o_code    (code_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_gap_r <= 1'b0;
      b_break_r <= 1'b0;
      b_marker_r <= 1'b0;
      b_dropped_r <= '0;
      b_index_r <= '0;
      index_r <= '0;
    end else begin
      b_valid_r <= a_valid_r;
      b_gap_r <= a_valid_r && a_gap;
      b_break_r <= a_valid_r && (a_gap || a_break_r);
      b_marker_r <= a_valid_r && a_word_r.marker;
      if (a_valid_r) begin
        b_dropped_r <= a_word_r.dropped;
        b_index_r <= index_r + SAMPLE_IDX_W'(a_word_r.dropped);
        index_r <= index_r + SAMPLE_IDX_W'(a_word_r.dropped) + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_sample_r <= '{q: code_q, i: code_i};
    end
  end

  assign o_sample_index = index_r;
  assign o_marker_valid = b_valid_r && b_marker_r;
  assign o_marker_index = b_index_r;

  // Pulse blanker. The sample waits four cycles after its format stage, so
  // that the calibration interval that its marker opens or closes is in place.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[BLANKER_DELAY-1:1], b_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      delay_sample_r <= b_sample_r;
      delay_index_r  <= b_index_r;
      delay_gap_r    <= b_gap_r;
      delay_break_r  <= b_break_r;
    end
  end

  jsh_blanker u_blanker (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (delay_valid_r[BLANKER_DELAY]),
      .i_sample        (delay_sample_r),
      .i_index         (delay_index_r),
      .i_gap           (delay_gap_r),
      .i_break         (delay_break_r),
      .i_cal_active    (i_cal_active),
      .i_cal_start     (i_cal_start),
      .i_cal_end       (i_cal_end),
      .i_commit        (commit_take),
      .i_commit_at     (commit_at),
      .i_staged        (blank_staged),
      .o_valid         (blank_valid),
      .o_sample        (blank_sample),
      .o_index         (blank_index),
      .o_gap           (blank_gap),
      .o_break         (blank_break),
      .o_bypass        (blank_bypass),
      .o_flag          (blank_flag),
      .o_leave_need    (leave_need),
      .o_line_enter    (line_enter),
      .o_enabled       (blank_enabled),
      .o_pending_enable(blank_pending_enable),
      .o_level         (blank_level),
      .o_count         (blank_count),
      .o_pulses        (blank_pulses),
      .o_status        (blank_status),
      .o_irq           (o_blank_irq)
  );

  // CW notch
  jsh_notch_cascade u_notch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (blank_valid),
      .i_sample     (blank_sample),
      .i_index      (blank_index),
      .i_gap        (blank_gap),
      .i_break      (blank_break),
      .i_bypass     (blank_bypass),
      .i_flag       (blank_flag),
      .i_reg_take   (notch_take),
      .i_reg_write  (i_reg_req.write),
      .i_reg_offset (i_reg_req.addr[7:0]),
      .i_reg_wdata  (i_reg_req.wdata),
      .i_in_index   (index_r),
      .o_reg_mapped (notch_mapped),
      .o_reg_rdata  (notch_rdata),
      .o_reg_refusal(notch_refusal),
      .o_commit_take(commit_take),
      .o_commit_at  (commit_at),
      .o_valid      (ring_valid),
      .o_sample     (ring_sample),
      .o_index      (ring_index),
      .o_gap        (ring_gap),
      .o_flag       (ring_flag),
      .o_notched    (ring_notched),
      .o_irq        (o_notch_irq)
  );

  assign o_tap_valid = ring_valid;
  assign o_tap_sample = ring_sample;
  assign o_tap_index = ring_index;
  assign o_tap_flag = ring_flag;
  assign o_tap_notched = ring_notched;

  // Time base
  // The generation steps only when a report or reset finds a whole ring of
  // samples delivered since the last one. A long overrun reports on nearly
  // every sample, and stepping on each would wrap the 8-bit value while records
  // of the old time base are still on their way.
  assign total_sum = {1'b0, total_dropped_r} + (TOTAL_W + 1)'(b_dropped_r);
  assign time_break = b_gap_r || adc_reset_seen;
  assign break_start = time_break && (clean_run_r == CLEAN_FULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
      clean_run_r <= CLEAN_FULL;
      lost_r <= 1'b0;
      gen_step_r <= 1'b0;
      overrun_r <= 1'b0;
      total_dropped_r <= '0;
    end else begin
      gen_r <= gen_r + GEN_W'(break_start);
      lost_r <= time_break;
      gen_step_r <= break_start;
      if (time_break) begin
        clean_run_r <= '0;
      end else if (b_valid_r && clean_run_r != CLEAN_FULL) begin
        clean_run_r <= clean_run_r + 1'b1;
      end
      if (b_gap_r) begin
        overrun_r <= 1'b1;
        total_dropped_r <= total_sum[TOTAL_W] ? '1 : total_sum[TOTAL_W-1:0];
      end else if (clear_overrun) begin
        overrun_r <= 1'b0;
      end
    end
  end

  assign o_timebase_gen = gen_r;
  assign o_input_lost   = lost_r;
  assign o_timebase_irq = gen_step_r;

  // AGC, unflagged samples only
  jsh_agc #(
      .COUNT_W(AGC_W)
  ) u_agc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (blank_valid && !blank_flag),
      .i_sample  (blank_sample),
      .i_window  (agc_window),
      .o_counts_i(agc_counts_i),
      .o_counts_q(agc_counts_q)
  );

  // Ring
  jsh_sample_ring #(
      .RING_SAMPLES (RING_SAMPLES),
      .BLOCK_SAMPLES(BLOCK_SAMPLES),
      .QUEUE_DEPTH  (QUEUE_DEPTH)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (ring_valid),
      .i_sample       (ring_sample),
      .i_flag         (ring_flag),
      .i_index        (ring_index),
      .i_next_index   (ring_index + 1'b1),
      .i_gap          (ring_gap),
      .o_queue_level  (queue_level),
      .i_rd_valid     (i_rd_valid),
      .i_rd_addr      (i_rd_addr),
      .o_rd_ready     (o_rd_ready),
      .o_rd_data_valid(o_rd_data_valid),
      .o_rd_data      (o_rd_data),
      .o_rd_flags     (o_rd_flags),
      .o_writer_block (o_writer_block)
  );

  // Registers
  jsh_sample_in_regs #(
      .BAND   (BAND),
      .AGC_W  (AGC_W),
      .TOTAL_W(TOTAL_W)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_live                (core_live_r),
      .i_reg_req             (i_reg_req),
      .o_reg_rsp             (o_reg_rsp),
      .i_index               (index_r),
      .i_gen                 (gen_r),
      .i_adc_in_reset        (!adc_live_core),
      .i_overrun             (overrun_r),
      .i_dropped             (total_dropped_r),
      .i_agc_counts_i        (agc_counts_i),
      .i_agc_counts_q        (agc_counts_q),
      .o_width_m1            (width_m1),
      .o_enc                 (enc),
      .o_agc_window          (agc_window),
      .o_clear_overrun       (clear_overrun),
      .o_notch_take          (notch_take),
      .i_notch_mapped        (notch_mapped),
      .i_notch_rdata         (notch_rdata),
      .i_notch_refusal       (notch_refusal),
      .o_blank_staged        (blank_staged),
      .i_blank_enabled       (blank_enabled),
      .i_blank_pending_enable(blank_pending_enable),
      .i_blank_level         (blank_level),
      .i_blank_count         (blank_count),
      .i_blank_pulses        (blank_pulses),
      .i_blank_status        (blank_status)
  );

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  // FIFO handshakes
  assert property (@(posedge i_adc_clk) !i_adc_rst_n |-> fifo_wr_flush);
  assert property (@(posedge i_adc_clk) !i_adc_rst_n |-> !(fifo_wr_valid && fifo_wr_ready));
  assert property (@(posedge i_adc_clk) disable iff (!i_adc_rst_n) $rose(
      i_adc_rst_n
  ) |-> !(fifo_wr_valid && fifo_wr_ready));
  assert property (@(posedge i_clk) disable iff (!reset_done) fifo_rd_ready |-> core_live_r);

  // The index only moves forward, by one plus the drop count
  assert property (@(posedge i_clk) disable iff (!past_valid) a_valid_r |=> (index_r == $past(
      index_r
  ) + SAMPLE_IDX_W'($past(
      a_word_r.dropped
  )) + 1'b1));
  assert property (@(posedge i_clk) disable iff (!past_valid) !a_valid_r |=> $stable(index_r));

  // The writer block never passes the block of the sample index
  assert property (@(posedge i_clk) disable iff (!reset_done)
    o_writer_block <= block_t'(index_r >> $clog2(
      BLOCK_SAMPLES
  )));

  // Every overrun or ADC reset stops the band, and only a break steps the generation
  assert property (@(posedge i_clk) disable iff (!past_valid) time_break |=> o_input_lost);
  assert property (@(posedge i_clk) disable iff (!past_valid) break_start |=> gen_r == $past(
      gen_r
  ) + 1'b1);
  assert property (@(posedge i_clk) disable iff (!past_valid) !break_start |=> $stable(gen_r));

  assert property (@(posedge i_clk) !core_live_r |-> !fifo_rd_ready);

  // Pops never outrun the ring queue, every ring push was reserved, and no
  // more samples are on their way to the line than it reports needs for
  assert property (@(posedge i_clk) disable iff (!reset_done) pop |-> ahead_r < AHEAD_W'(LEAVE_AHEAD));
  assert property (@(posedge i_clk) disable iff (!reset_done)
    4'(queue_level) + reserved_r <= 4'(QUEUE_DEPTH));
  assert property (@(posedge i_clk) disable iff (!reset_done)
    ring_valid |-> reserved_r >= ring_need);

  // One pop per four-cycle slot of the cascade
  assert property (@(posedge i_clk) disable iff (!past_valid) pop |=> !pop [* 3]);

  // The marker leaves at the format stage, four cycles before its sample
  // reaches the blanker, and the sample keeps its index on the way
  assert property (@(posedge i_clk) disable iff (!past_valid)
    o_marker_valid |-> ##(BLANKER_DELAY) (delay_valid_r[BLANKER_DELAY] &&
                                          delay_index_r == $past(o_marker_index, BLANKER_DELAY)));
`endif

endmodule
