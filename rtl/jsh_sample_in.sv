// Sample input of one band: ADC crossing, sample index, time base and ring
//
// The ADC side pushes raw codes into an async FIFO, or counts the sample when
// the FIFO is full and sends the count along with the next sample. The core
// side advances the band's sample index by that count, formats the codes, and
// feeds the AGC, the acquisition tap and the ring. Every overrun and ADC reset
// tells the scheduler to stop the band, and the first of a run of them steps
// the time-base generation.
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

    output block_t             o_writer_block,
    output sidx_t              o_sample_index,
    output logic   [GEN_W-1:0] o_timebase_gen,
    output logic               o_input_lost,
    output logic               o_timebase_irq,
    output logic               o_adc_in_reset,

    output logic    o_tap_valid,
    output sample_t o_tap_sample,
    output sidx_t   o_tap_index,

    output logic  o_marker_valid,
    output sidx_t o_marker_index,

    // CW notch
    input  logic  i_cal_active,
    input  sidx_t i_cal_start,
    input  sidx_t i_cal_end,
    output logic  o_notch_irq,
    output logic  o_tap_notched
);

  localparam int DROP_W = 16;
  localparam int TOTAL_W = 32;
  localparam int AGC_W = 32;
  localparam int QUEUE_DEPTH = 4;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [AGC_W-1:0] AGC_WINDOW_RESET = 32'd65536;
  localparam logic [AGC_W-1:0] AGC_WINDOW_MIN = 32'd256;
  localparam logic [1:0] WIDTH_M1_RESET = 2'd1;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BASE = REG_ADDR_W'(int'(WIN_INPUT) + BAND * int'(INPUT_BAND_STRIDE));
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
  logic                                  adc_live_r;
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
  logic      [           3:0]            reserved;
  logic                                  room;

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

  logic      [     GEN_W-1:0]            gen_r;
  logic      [   CLEAN_W-1:0]            clean_run_r;
  logic                                  time_break;
  logic                                  break_start;
  logic                                  lost_r;
  logic                                  gen_step_r;
  logic                                  overrun_r;
  logic      [   TOTAL_W-1:0]            total_dropped_r;
  logic      [     TOTAL_W:0]            total_sum;

  logic      [           1:0]            width_m1_r;
  logic      [           1:0]            enc_r;
  logic      [     AGC_W-1:0]            agc_window_r;
  logic      [           3:0][AGC_W-1:0] agc_counts_i;
  logic      [           3:0][AGC_W-1:0] agc_counts_q;

  logic                                  reg_accept;
  logic                                  reg_write;
  logic      [           7:0]            reg_offset;
  logic                                  reg_in_window;
  logic      [REG_DATA_W-1:0]            reg_wdata;
  logic                                  clear_overrun;
  logic                                  rsp_valid_r;
  logic      [REG_DATA_W-1:0]            rsp_rdata_r;
  logic                                  rsp_error_r;
  logic      [REG_DATA_W-1:0]            read_data;
  logic                                  read_error;
  logic      [          15:0]            index_hi_r;

  // ADC side. The FIFO holds its write side while either side is in reset or
  // flushing, and a sample refused then is dropped uncounted. Only a full
  // FIFO counts as an overrun.
  assign adc_open = !fifo_wr_flush;
  assign fifo_wr_valid = i_adc_valid && adc_open;
  assign fifo_wr_data = '{dropped: drop_count_r, marker: i_cal_marker, q: i_adc_q, i: i_adc_i};

  always_ff @(posedge i_adc_clk) begin
    if (!i_adc_rst_n || !adc_open) begin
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
      .i_wclk  (i_adc_clk),
      .i_wrst_n(i_adc_rst_n),
      .i_wvalid(fifo_wr_valid),
      .i_wdata (fifo_wr_data),
      .o_wready(fifo_wr_ready),
      // Only the ready and flush levels are used
      /* verilator lint_off PINCONNECTEMPTY */
      .o_wfull (),
      .o_wflush(fifo_wr_flush),
      .i_rclk  (i_clk),
      .i_rrst_n(i_rst_n),
      .o_rvalid(fifo_rd_valid),
      .o_rdata (fifo_rd_data),
      .i_rready(fifo_rd_ready),
      .o_rempty(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rflush(fifo_rd_flush)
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
  always_ff @(posedge i_adc_clk) begin
    if (!i_adc_rst_n) begin
      adc_live_r <= 1'b0;
    end else begin
      adc_live_r <= 1'b1;
    end
  end

  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_adc_live_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (adc_live_r),
      .o_data (adc_live_core)
  );

  assign o_adc_in_reset = !adc_live_core;

  // Pop only with room in the ring queue for every sample in flight. A
  // sample after a gap can need two entries, one without.
  assign a_gap = (a_word_r.dropped != '0);
  assign reserved = (a_valid_r ? (a_gap ? 4'd2 : 4'd1) : 4'd0) +
                    (b_valid_r ? (b_gap_r ? 4'd2 : 4'd1) : 4'd0);
  assign room = (4'(queue_level) + reserved +
                 ((fifo_rd_valid && fifo_rd_data.dropped != '0) ? 4'd2 : 4'd1)) <=
      4'(QUEUE_DEPTH);
  assign fifo_rd_ready = core_live_r && room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= fifo_rd_valid && fifo_rd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_rd_valid && fifo_rd_ready) begin
      a_word_r <= fifo_rd_data;
    end
  end

  // Format and stamp
  jsh_sample_fmt u_fmt_i (
      .i_raw     (a_word_r.i),
      .i_width_m1(width_m1_r),
      .i_enc     (enc_r),
      .o_code    (code_i)
  );

  jsh_sample_fmt u_fmt_q (
      .i_raw     (a_word_r.q),
      .i_width_m1(width_m1_r),
      .i_enc     (enc_r),
      .o_code    (code_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_gap_r <= 1'b0;
      b_marker_r <= 1'b0;
      b_dropped_r <= '0;
      b_index_r <= '0;
      index_r <= '0;
    end else begin
      b_valid_r <= a_valid_r;
      b_gap_r <= a_valid_r && a_gap;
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
  assign o_tap_valid = b_valid_r;
  assign o_tap_sample = b_sample_r;
  assign o_tap_index = b_index_r;
  assign o_marker_valid = b_valid_r && b_marker_r;
  assign o_marker_index = b_index_r;
  assign o_notch_irq = 1'b0;
  assign o_tap_notched = 1'b0;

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

  // AGC
  jsh_agc #(
      .COUNT_W(AGC_W)
  ) u_agc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (b_valid_r),
      .i_sample  (b_sample_r),
      .i_window  (agc_window_r),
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
      .i_valid        (b_valid_r),
      .i_sample       (b_sample_r),
      .i_index        (b_index_r),
      .i_next_index   (index_r),
      .i_gap          (b_gap_r),
      .o_queue_level  (queue_level),
      .i_rd_valid     (i_rd_valid),
      .i_rd_addr      (i_rd_addr),
      .o_rd_ready     (o_rd_ready),
      .o_rd_data_valid(o_rd_data_valid),
      .o_rd_data      (o_rd_data),
      .o_writer_block (o_writer_block)
  );

  // Registers
  assign reg_accept = i_reg_req.valid && !rsp_valid_r && core_live_r;
  assign reg_write = reg_accept && i_reg_req.write;
  assign reg_offset = i_reg_req.addr[7:0];
  assign reg_in_window = (i_reg_req.addr[REG_ADDR_W-1:8] == WINDOW_BASE[REG_ADDR_W-1:8]);
  assign reg_wdata = i_reg_req.wdata;
  assign clear_overrun = reg_write && reg_in_window && (reg_offset == REG_IN_STATUS[7:0]) &&
                         reg_wdata[0];

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique casez (reg_offset)
      REG_IN_CTRL[7:0]: read_data = REG_DATA_W'({enc_r, width_m1_r});
      REG_IN_INDEX_LO[7:0]: read_data = index_r[31:0];
      REG_IN_INDEX_HI[7:0]: read_data = REG_DATA_W'(index_hi_r);
      REG_IN_STATUS[7:0]: read_data = REG_DATA_W'({gen_r, 6'b0, !adc_live_core, overrun_r});
      REG_IN_DROPPED[7:0]: read_data = total_dropped_r;
      REG_IN_AGC_WINDOW[7:0]: read_data = agc_window_r;
      8'b0010_??00: read_data = agc_counts_i[reg_offset[3:2]];
      8'b0011_??00: read_data = agc_counts_q[reg_offset[3:2]];
      default: read_error = 1'b1;
    endcase
    if (!reg_in_window) begin
      read_data  = '0;
      read_error = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_m1_r <= WIDTH_M1_RESET;
      enc_r <= ENC_SIGN_MAG;
      agc_window_r <= AGC_WINDOW_RESET;
      index_hi_r <= '0;
    end else if (reg_accept && reg_in_window) begin
      if (reg_write) begin
        if (reg_offset == REG_IN_CTRL[7:0]) begin
          width_m1_r <= reg_wdata[1:0];
          enc_r <= reg_wdata[3:2];
        end
        if (reg_offset == REG_IN_AGC_WINDOW[7:0]) begin
          agc_window_r <= (reg_wdata < AGC_WINDOW_MIN) ? AGC_WINDOW_MIN : reg_wdata;
        end
      end else if (reg_offset == REG_IN_INDEX_LO[7:0]) begin
        index_hi_r <= index_r[SAMPLE_IDX_W-1:32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_rdata_r <= '0;
      rsp_error_r <= 1'b0;
    end else begin
      rsp_valid_r <= reg_accept;
      rsp_error_r <= reg_accept && read_error;
      rsp_rdata_r <= (reg_accept && !i_reg_req.write && !read_error) ? read_data : '0;
    end
  end

  assign o_reg_rsp = '{
          valid: rsp_valid_r,
          rdata: rsp_rdata_r,
          error: rsp_error_r,
          refused: 1'b0
      };

`ifndef SYNTHESIS
  // FIFO handshakes
  assert property (@(posedge i_adc_clk) !i_adc_rst_n |-> !(fifo_wr_valid && fifo_wr_ready));
  assert property (@(posedge i_adc_clk) disable iff (!i_adc_rst_n) $rose(
      i_adc_rst_n
  ) |-> !(fifo_wr_valid && fifo_wr_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_rd_ready |-> core_live_r);

  // The index only moves forward, by one plus the drop count
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |=> (index_r == $past(
      index_r
  ) + SAMPLE_IDX_W'($past(
      a_word_r.dropped
  )) + 1'b1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !a_valid_r |=> $stable(index_r));

  // The writer block never passes the block of the sample index
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_writer_block <= block_t'(index_r >> $clog2(
      BLOCK_SAMPLES
  )));

  // Every overrun or ADC reset stops the band, and only a break steps the generation
  assert property (@(posedge i_clk) disable iff (!i_rst_n) time_break |=> o_input_lost);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) break_start |=> gen_r == $past(
      gen_r
  ) + 1'b1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !break_start |=> $stable(gen_r));

  // One response per accepted request, never in reset or the cycle after
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> $past(reg_accept));
  assert property (@(posedge i_clk) !core_live_r |-> !reg_accept && !fifo_rd_ready);

  // Valid drops for a cycle after each response, or a held request looks new
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r && i_reg_req.valid |=> !i_reg_req.valid);

  // Pops never outrun the ring queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    4'(queue_level) + reserved <= 4'(QUEUE_DEPTH));
`endif

endmodule
