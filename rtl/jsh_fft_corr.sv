// FFT correlator of the acquisition engine. At the start of a search the code
// frame goes through the forward FFT into the code RAM. Then every slot is read
// row by row: each 1 ms block goes through the forward FFT, the bin excision,
// the code-spectrum multiply and two inverse FFTs into the power accumulator,
// and the last block of a row feeds the peak logic, the slot merge and finally
// the result writer.
module jsh_fft_corr
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Search control
    input  logic            i_start,
    input  acq_search_cfg_t i_cfg,
    output logic            o_busy,
    output logic            o_done,
    output logic            o_error,

    // Resampled slots
    input  logic      i_slot_valid,
    input  acq_slot_t i_slot,
    output logic      o_slot_ready,
    output logic      o_slot_release,

    // Block reads
    output logic        o_bb_req_valid,
    output acq_bb_req_t o_bb_req,
    input  logic        i_bb_req_ready,
    input  logic        i_bb_valid,
    input  bb_sample_t  i_bb_sample,
    input  logic        i_bb_last,

    // Result writes
    output logic                      o_aw_valid,
    output axi_req_t                  o_aw,
    input  logic                      i_aw_ready,
    output logic                      o_w_valid,
    output logic     [AXI_DATA_W-1:0] o_w_data,
    output logic                      o_w_last,
    input  logic                      i_w_ready,
    input  logic                      i_b_valid,
    input  logic     [           1:0] i_b_resp
);

  localparam int MAX_REQUESTS = 2;
  localparam int MAX_OPEN_SLOTS = 2;
  localparam int TAG_DEPTH = 4;
  localparam int COUNT_W = 2;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam frame_tag_t CODE_TAG = '{code: 1'b1, default: '0};

  // Search state
  logic busy_r;
  logic start;
  logic stopping;
  logic quiet;
  logic error_end_r;
  logic writer_done;

  assign start = i_start && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      error_end_r <= 1'b0;
    end else begin
      error_end_r <= busy_r && stopping && quiet && !error_end_r;
      if (start) begin
        busy_r <= 1'b1;
      end else if (writer_done || error_end_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = writer_done;
  assign o_error = error_end_r;

  // Code frame
  logic  code_valid;
  cplx_t code_sample;
  logic  code_last;
  logic  code_busy;
  logic  code_sent_r;

  jsh_fft_corr_code u_code (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (start),
      .o_valid (code_valid),
      .o_sample(code_sample),
      .o_last  (code_last),
      .o_busy  (code_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      code_sent_r <= 1'b0;
    end else if (code_last) begin
      code_sent_r <= 1'b1;
    end
  end

  // Slot in hand and request position
  logic                        held_r;
  logic                        loaded_r;
  logic                        last_taken_r;
  logic                        half_r;
  slot_idx_t                   slot_r;
  logic                        search_last_r;
  logic        [ ACQ_MS_W-1:0] block_r;
  logic        [ ACQ_MS_W-1:0] block_last_r;
  logic        [      ROW_W:0] row_r;
  logic        [      ROW_W:0] row_last_r;
  logic signed [DOPPLER_W-1:0] doppler_r;
  logic        [  COUNT_W-1:0] requests_r;
  logic        [  COUNT_W-1:0] open_slots_r;
  logic                        req_valid_r;
  acq_bb_req_t                 req_r;
  frame_tag_t                  req_tag_r;
  logic                        slot_take;
  logic                        req_fire;
  logic                        block_end;
  logic                        req_head_valid;
  frame_tag_t                  req_head;
  logic                        slot_done;
  logic                        error_release;
  logic                        record_gone;
  logic                        release_r;
  logic        [ ACQ_MS_W-1:0] slot_blocks;

  // Ready and valid outputs are gated with the reset itself, so nothing is
  // handed over in the cycle a reset starts
  assign o_slot_ready = i_rst_n && busy_r && code_sent_r && !held_r && !last_taken_r && !stopping &&
      (open_slots_r < COUNT_W'(MAX_OPEN_SLOTS));
  assign slot_take = i_slot_valid && o_slot_ready;
  assign req_fire = o_bb_req_valid && i_bb_req_ready;
  assign block_end = i_bb_valid && i_bb_last;
  assign slot_done = block_end && req_head.slot_end;
  assign error_release = stopping && loaded_r && !req_valid_r && (requests_r == '0);

  // Blocks per row: nc_blocks, at most the slot's blocks, at least one
  always_comb begin
    slot_blocks = i_cfg.nc_blocks;
    if (i_slot.num_blocks < slot_blocks) begin
      slot_blocks = i_slot.num_blocks;
    end
    if (slot_blocks == '0) begin
      slot_blocks = ACQ_MS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      held_r <= 1'b0;
      loaded_r <= 1'b0;
      last_taken_r <= 1'b0;
      block_r <= '0;
      row_r <= '0;
      req_valid_r <= 1'b0;
      release_r <= 1'b0;
    end else begin
      release_r <= slot_done || error_release;

      if (slot_take) begin
        held_r <= 1'b1;
        loaded_r <= 1'b1;
        last_taken_r <= i_slot.last;
        block_r <= '0;
        row_r <= '0;
      end else begin
        if (slot_done || error_release) begin
          held_r <= 1'b0;
        end
        if (error_release) begin
          loaded_r <= 1'b0;
        end else if (req_fire && (block_r == block_last_r) && (row_r == row_last_r)) begin
          loaded_r <= 1'b0;
        end
        if (req_fire) begin
          if (block_r == block_last_r) begin
            block_r <= '0;
            row_r   <= row_r + 1'b1;
          end else begin
            block_r <= block_r + 1'b1;
          end
        end
      end

      if (req_fire) begin
        req_valid_r <= 1'b0;
      end else if (loaded_r && !req_valid_r && !stopping && (requests_r < COUNT_W'(MAX_REQUESTS))) begin
        req_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
      slot_r <= '0;
      search_last_r <= 1'b0;
      block_last_r <= '0;
      row_last_r <= '0;
      doppler_r <= '0;
    end else if (slot_take) begin
      half_r <= i_slot.half;
      slot_r <= i_slot.slot;
      search_last_r <= i_slot.last;
      block_last_r <= slot_blocks - 1'b1;
      row_last_r <= {i_cfg.half_rows, 1'b0};
      doppler_r <= DOPPLER_W'(i_cfg.doppler_centre) - DOPPLER_W'(signed'({1'b0, i_cfg.half_rows}));
    end else if (req_fire && (block_r == block_last_r)) begin
      doppler_r <= doppler_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!req_valid_r) begin
      req_r.half <= half_r;
      req_r.block <= block_r;
      req_r.rotate <= doppler_r[0];
      req_tag_r.code <= 1'b0;
      req_tag_r.first <= (block_r == '0);
      req_tag_r.last <= (block_r == block_last_r);
      req_tag_r.slot_end <= (block_r == block_last_r) && (row_r == row_last_r);
      req_tag_r.search_last <= search_last_r;
      req_tag_r.slot <= slot_r;
      req_tag_r.doppler <= doppler_r;
    end
  end

  assign o_bb_req_valid = i_rst_n && req_valid_r;
  assign o_bb_req = req_r;
  assign o_slot_release = release_r;

  // Requests outstanding until their last sample, slots until their record is gone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      requests_r   <= '0;
      open_slots_r <= '0;
    end else begin
      requests_r   <= requests_r + COUNT_W'(req_fire) - COUNT_W'(block_end);
      open_slots_r <= open_slots_r + COUNT_W'(slot_take) - COUNT_W'(record_gone);
    end
  end

  logic                   req_tags_ready;
  logic [TAG_COUNT_W-1:0] req_tags_count;

  jsh_sync_fifo #(
      .DEPTH  (TAG_DEPTH),
      .WIDTH  ($bits(frame_tag_t)),
      .USE_RAM(1'b0)
  ) u_req_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_fire),
      .i_data (req_tag_r),
      .o_ready(req_tags_ready),
      .o_valid(req_head_valid),
      .o_data (req_head),
      .i_ready(block_end),
      .o_count(req_tags_count)
  );

  // Forward FFT input
  logic                    in_valid_r;
  cplx_t                   in_sample_r;
  logic                    in_last_r;
  frame_tag_t              in_tag_r;
  logic     [ENERGY_W-1:0] in_energy_r;
  logic     [2*BB_W-1:0]   square_i;
  logic     [2*BB_W-1:0]   square_q;

  assign square_i = (2 * BB_W)'(i_bb_sample.i) * (2 * BB_W)'(i_bb_sample.i);
  assign square_q = (2 * BB_W)'(i_bb_sample.q) * (2 * BB_W)'(i_bb_sample.q);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= code_valid || i_bb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_valid) begin
      in_sample_r <= code_sample;
      in_last_r <= code_last;
      in_tag_r <= CODE_TAG;
      in_energy_r <= '0;
    end else begin
      in_sample_r.re <= FFT_DATA_W'(i_bb_sample.i) <<< BB_GAIN_SHIFT;
      in_sample_r.im <= FFT_DATA_W'(i_bb_sample.q) <<< BB_GAIN_SHIFT;
      in_last_r <= i_bb_last;
      in_tag_r <= req_head;
      in_energy_r <= ENERGY_W'(square_i) + ENERGY_W'(square_q);
    end
  end

  // Block energy and the excision limit of each frame
  logic [ ENERGY_W-1:0] energy_r;
  logic [ ENERGY_W-1:0] frame_energy;
  logic [ ENERGY_W-1:0] frame_share;
  logic [  LIMIT_W-1:0] frame_limit;
  logic                 limits_ready;
  logic                 limit_head_valid;
  logic [  LIMIT_W-1:0] limit_head;
  logic [TAG_COUNT_W-1:0] limits_count;

  assign frame_energy = energy_r + in_energy_r;
  assign frame_share  = frame_energy >> EXCISION_SHIFT;
  assign frame_limit  = (frame_share > ENERGY_W'(EXCISION_CAP)) ? EXCISION_CAP : LIMIT_W'(frame_share);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r <= '0;
    end else if (in_valid_r) begin
      energy_r <= in_last_r ? '0 : frame_energy;
    end
  end

  logic                         forward_valid;
  logic signed [FFT_DATA_W-1:0] forward_re;
  logic signed [FFT_DATA_W-1:0] forward_im;
  logic        [  FFT_LOG2-1:0] forward_index;
  logic                         forward_last;

  jsh_fft #(
      .INVERSE(1'b0),
      .DATA_W (FFT_DATA_W),
      .SCALE  (FFT_SCALE)
  ) u_forward (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_re   (in_sample_r.re),
      .i_im   (in_sample_r.im),
      .o_valid(forward_valid),
      .o_re   (forward_re),
      .o_im   (forward_im),
      .o_index(forward_index),
      .o_last (forward_last)
  );

  logic                         forward_tags_ready;
  logic                         forward_head_valid;
  frame_tag_t                   forward_head;
  logic       [TAG_COUNT_W-1:0] forward_tags_count;

  jsh_sync_fifo #(
      .DEPTH  (TAG_DEPTH),
      .WIDTH  ($bits(frame_tag_t)),
      .USE_RAM(1'b0)
  ) u_forward_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r && in_last_r),
      .i_data (in_tag_r),
      .o_ready(forward_tags_ready),
      .o_valid(forward_head_valid),
      .o_data (forward_head),
      .i_ready(forward_valid && forward_last),
      .o_count(forward_tags_count)
  );

  jsh_sync_fifo #(
      .DEPTH  (TAG_DEPTH),
      .WIDTH  (LIMIT_W),
      .USE_RAM(1'b0)
  ) u_forward_limits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r && in_last_r),
      .i_data (frame_limit),
      .o_ready(limits_ready),
      .o_valid(limit_head_valid),
      .o_data (limit_head),
      .i_ready(forward_valid && forward_last),
      .o_count(limits_count)
  );

  // Spectrum multiply
  logic       mul_valid;
  cplx_t      mul_product;
  cplx_t      mul_phased;
  logic       mul_last;
  frame_tag_t mul_tag;
  logic       mul_idle;

  cplx_t      forward_sample;

  assign forward_sample.re = forward_re;
  assign forward_sample.im = forward_im;

  jsh_fft_corr_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (forward_valid),
      .i_sample (forward_sample),
      .i_index  (forward_index),
      .i_last   (forward_last),
      .i_tag    (forward_head),
      .i_limit  (limit_head),
      .o_valid  (mul_valid),
      .o_product(mul_product),
      .o_phased (mul_phased),
      .o_last   (mul_last),
      .o_tag    (mul_tag),
      .o_idle   (mul_idle)
  );

  // Inverse FFTs, even and odd cells
  logic                         even_valid;
  logic signed [FFT_DATA_W-1:0] even_re;
  logic signed [FFT_DATA_W-1:0] even_im;
  logic        [  FFT_LOG2-1:0] even_index;
  logic                         even_last;
  logic                         odd_valid;
  logic signed [FFT_DATA_W-1:0] odd_re;
  logic signed [FFT_DATA_W-1:0] odd_im;
  logic        [  FFT_LOG2-1:0] odd_index;
  logic                         odd_last;

  jsh_fft #(
      .INVERSE(1'b1),
      .DATA_W (FFT_DATA_W),
      .SCALE  (FFT_SCALE)
  ) u_inverse_even (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_re   (mul_product.re),
      .i_im   (mul_product.im),
      .o_valid(even_valid),
      .o_re   (even_re),
      .o_im   (even_im),
      .o_index(even_index),
      .o_last (even_last)
  );

  jsh_fft #(
      .INVERSE(1'b1),
      .DATA_W (FFT_DATA_W),
      .SCALE  (FFT_SCALE)
  ) u_inverse_odd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_re   (mul_phased.re),
      .i_im   (mul_phased.im),
      .o_valid(odd_valid),
      .o_re   (odd_re),
      .o_im   (odd_im),
      .o_index(odd_index),
      .o_last (odd_last)
  );

  logic                         inverse_tags_ready;
  logic                         inverse_head_valid;
  frame_tag_t                   inverse_head;
  logic       [TAG_COUNT_W-1:0] inverse_tags_count;

  jsh_sync_fifo #(
      .DEPTH  (TAG_DEPTH),
      .WIDTH  ($bits(frame_tag_t)),
      .USE_RAM(1'b0)
  ) u_inverse_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid && mul_last),
      .i_data (mul_tag),
      .o_ready(inverse_tags_ready),
      .o_valid(inverse_head_valid),
      .o_data (inverse_head),
      .i_ready(even_valid && even_last),
      .o_count(inverse_tags_count)
  );

  // Power and accumulation
  logic                     acc_valid;
  logic       [ PAIR_W-1:0] acc_pair;
  logic       [POWER_W-1:0] acc_even;
  logic       [POWER_W-1:0] acc_odd;
  logic                     acc_last;
  frame_tag_t               acc_tag;
  logic                     acc_idle;

  cplx_t                    even_sample;
  cplx_t                    odd_sample;

  assign even_sample.re = even_re;
  assign even_sample.im = even_im;
  assign odd_sample.re  = odd_re;
  assign odd_sample.im  = odd_im;

  jsh_fft_corr_acc u_acc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(even_valid),
      .i_even (even_sample),
      .i_odd  (odd_sample),
      .i_pair (even_index),
      .i_last (even_last),
      .i_tag  (inverse_head),
      .o_valid(acc_valid),
      .o_pair (acc_pair),
      .o_even (acc_even),
      .o_odd  (acc_odd),
      .o_last (acc_last),
      .o_tag  (acc_tag),
      .o_idle (acc_idle)
  );

  // Peaks, merge and result writes
  logic        row_valid;
  row_result_t row;
  logic        peak_idle;

  jsh_fft_corr_peak u_peak (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alpha    (i_cfg.cfar_alpha),
      .i_valid    (acc_valid),
      .i_pair     (acc_pair),
      .i_even     (acc_even),
      .i_odd      (acc_odd),
      .i_last     (acc_last),
      .i_tag      (acc_tag),
      .o_row_valid(row_valid),
      .o_row      (row),
      .o_idle     (peak_idle)
  );

  logic           record_valid;
  result_record_t record;
  logic           record_ready;
  logic           merge_idle;

  // Clipped counts of the open slots, in the order they were taken, since
  // records leave in that order too
  logic [RECORD_CLIPPED_W-1:0] clipped_r        [MAX_OPEN_SLOTS];
  logic                        clipped_write_r;
  logic                        clipped_read_r;
  logic [       CLIPPED_W-1:0] clipped_cap;

  assign clipped_cap = CLIPPED_W'({RECORD_CLIPPED_W{1'b1}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      clipped_write_r <= 1'b0;
      clipped_read_r  <= 1'b0;
    end else begin
      if (slot_take) begin
        clipped_write_r <= !clipped_write_r;
      end
      if (record_valid && record_ready) begin
        clipped_read_r <= !clipped_read_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_take) begin
      clipped_r[clipped_write_r] <= (i_slot.clipped > clipped_cap) ? '1 :
          RECORD_CLIPPED_W'(i_slot.clipped);
    end
  end

  jsh_fft_corr_merge u_merge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (start),
      .i_row_valid   (row_valid),
      .i_row         (row),
      .i_clipped     (clipped_r[clipped_read_r]),
      .o_record_valid(record_valid),
      .o_record      (record),
      .i_record_ready(record_ready),
      .o_idle        (merge_idle)
  );

  logic writer_idle;

  jsh_fft_corr_writer u_writer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (start),
      .i_result_base (i_cfg.result_base),
      .i_record_valid(record_valid),
      .i_record      (record),
      .o_record_ready(record_ready),
      .o_record_gone (record_gone),
      .o_done        (writer_done),
      .o_error       (stopping),
      .o_idle        (writer_idle),
      .o_aw_valid    (o_aw_valid),
      .o_aw          (o_aw),
      .i_aw_ready    (i_aw_ready),
      .o_w_valid     (o_w_valid),
      .o_w_data      (o_w_data),
      .o_w_last      (o_w_last),
      .i_w_ready     (i_w_ready),
      .i_b_valid     (i_b_valid),
      .i_b_resp      (i_b_resp)
  );

  // The tag counts are only read by assertions
  logic unused_counts;
  assign unused_counts = ^{req_tags_count, forward_tags_count, inverse_tags_count, limits_count};

  // Everything drained after an error
  assign quiet = !held_r && !req_valid_r && (requests_r == '0) && !code_busy && !in_valid_r &&
      !req_head_valid && !forward_head_valid && mul_idle && !inverse_head_valid && acc_idle &&
      peak_idle && merge_idle && writer_idle;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid) busy_r && !start |-> $stable(i_cfg));
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_bb_req_valid && !i_bb_req_ready |=> o_bb_req_valid && $stable(
      o_bb_req
  ));
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      busy_r && i_slot_valid && !o_slot_ready |=> !busy_r || (i_slot_valid && $stable(
      i_slot
  )));
  a_block_requested :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_bb_valid |-> req_head_valid);
  a_code_or_block :
  assert property (@(posedge i_clk) disable iff (!reset_done) !(code_valid && i_bb_valid));
  a_request_limit :
  assert property (@(posedge i_clk) disable iff (!reset_done) requests_r <= COUNT_W'(MAX_REQUESTS));
  a_req_tags_match :
  assert property (@(posedge i_clk) disable iff (!reset_done) TAG_COUNT_W'(requests_r) == req_tags_count);
  a_frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      int'(forward_tags_count) < TAG_DEPTH && int'(inverse_tags_count) < TAG_DEPTH);
  a_req_tags_room :
  assert property (@(posedge i_clk) disable iff (!reset_done) req_fire |-> req_tags_ready);
  a_forward_tags_room :
  assert property (@(posedge i_clk) disable iff (!reset_done) in_valid_r && in_last_r |-> forward_tags_ready);
  a_limits_room :
  assert property (@(posedge i_clk) disable iff (!reset_done) in_valid_r && in_last_r |-> limits_ready);
  a_limits_match :
  assert property (@(posedge i_clk) disable iff (!reset_done) limits_count == forward_tags_count);
  a_forward_limited :
  assert property (@(posedge i_clk) disable iff (!reset_done) forward_valid |-> limit_head_valid);
  a_forward_tagged :
  assert property (@(posedge i_clk) disable iff (!reset_done) forward_valid |-> forward_head_valid);
  a_inverse_tags_room :
  assert property (@(posedge i_clk) disable iff (!reset_done) mul_valid && mul_last |-> inverse_tags_ready);
  a_inverse_tagged :
  assert property (@(posedge i_clk) disable iff (!reset_done) even_valid |-> inverse_head_valid);
  a_inverses_agree :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      (even_valid == odd_valid) && (even_valid -> (even_last == odd_last) && (even_index == odd_index)));
  a_done_and_error_apart :
  assert property (@(posedge i_clk) disable iff (!reset_done) !(o_done && o_error));
  a_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!reset_done) !busy_r |-> !o_aw_valid && !o_bb_req_valid);
`endif

endmodule
