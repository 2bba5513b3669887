// Baseband RAM in two single-port halves, block reads with half-bin rotation
//
// The resampler writes pairs of samples into one half while the correlator
// reads blocks of the other, so each half needs one port only. Block requests
// queue two deep behind the one being streamed, and a queued request starts
// in the cycle after the last sample of the previous one.
module jsh_acq_bb_ram
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_acq_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Resampler writes
    input logic                       i_wr_valid,
    input logic                       i_wr_half,
    input logic       [BB_ADDR_W-1:0] i_wr_index,
    input bb_sample_t                 i_wr_sample,

    // Block reads
    input  logic        i_req_valid,
    input  acq_bb_req_t i_req,
    output logic        o_req_ready,

    output logic       o_valid,
    output bb_sample_t o_sample,
    output logic       o_last
);

  localparam int HALVES = 2;
  localparam int WORD_W = 2 * $bits(bb_sample_t);
  localparam int WORDS = ACQ_HALF_SAMPLES / 2;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int K_W = FFT_LOG2;
  localparam int ROT_W = 8;
  localparam int ROT_PRODUCT_W = BB_W + ROT_W + 1;
  localparam int ROT_SHIFT = 7;
  localparam int ROT_HALF = 64;
  localparam int HALF_POINT = FFT_N / 2;

  // Place of a sample: the half that holds it and the word inside
  function automatic logic [WORD_ADDR_W:0] place(input logic half,
                                                 input logic [BB_ADDR_W-1:0] index);
    logic [BB_ADDR_W-1:0] local_index;
    logic upper;
    upper = half || (int'(index) >= ACQ_HALF_SAMPLES);
    local_index = (!half && upper) ? index - BB_ADDR_W'(ACQ_HALF_SAMPLES) : index;
    return {upper, WORD_ADDR_W'(local_index >> 1)};
  endfunction

  // Write side: pairs of samples
  bb_sample_t                   pair_r;
  logic                         wr_en_r;
  logic                         wr_ram_r;
  logic       [WORD_ADDR_W-1:0] wr_addr_r;
  logic       [     WORD_W-1:0] wr_data_r;
  logic       [  WORD_ADDR_W:0] wr_place;

  assign wr_place = place(i_wr_half, i_wr_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= i_wr_valid && i_wr_index[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid && !i_wr_index[0]) begin
      pair_r <= i_wr_sample;
    end
    if (i_wr_valid && i_wr_index[0]) begin
      wr_ram_r  <= wr_place[WORD_ADDR_W];
      wr_addr_r <= wr_place[WORD_ADDR_W-1:0];
      wr_data_r <= {i_wr_sample, pair_r};
    end
  end

  // Request queue
  logic              head_valid;
  acq_bb_req_t       head;
  logic              head_pop;
  logic        [1:0] queue_count;

  jsh_sync_fifo #(
      .DEPTH  (2),
      .WIDTH  ($bits(acq_bb_req_t)),
      .USE_RAM(1'b0)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .i_data (i_req),
      .o_ready(o_req_ready),
      .o_valid(head_valid),
      .o_data (head),
      .i_ready(head_pop),
      .o_count(queue_count)
  );

  // Block reader
  logic                          active_r;
  logic        [        K_W-1:0] k_r;
  acq_bb_req_t                   cur_r;
  logic                          block_end;
  logic                          rd_ram;
  logic        [WORD_ADDR_W-1:0] rd_addr;
  logic        [  WORD_ADDR_W:0] rd_place;

  assign block_end = active_r && (k_r == '1);
  assign head_pop = head_valid && (!active_r || block_end);
  assign rd_place = place(cur_r.half, BB_ADDR_W'({cur_r.block, k_r}));
  assign rd_ram = rd_place[WORD_ADDR_W];
  assign rd_addr = rd_place[WORD_ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      k_r <= '0;
      cur_r <= '0;
    end else if (head_pop) begin
      active_r <= 1'b1;
      k_r <= '0;
      cur_r <= head;
    end else if (active_r) begin
      active_r <= !block_end;
      k_r <= k_r + 1'b1;
    end
  end

  // RAM halves
  logic [HALVES-1:0][WORD_W-1:0] rdata;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );
`endif

  for (genvar ram = 0; ram < HALVES; ram++) begin : g_ram
    logic write;
    logic read;

    // Gated with the reset itself, since the registers behind the enables
    // only clear at the first edge in reset
    assign write = i_rst_n && wr_en_r && (wr_ram_r == 1'(ram));
    assign read  = i_rst_n && active_r && (rd_ram == 1'(ram));

    jsh_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? wr_addr_r : rd_addr),
        .i_wdata(wr_data_r),
        .o_rdata(rdata[ram])
    );

`ifndef SYNTHESIS
    a_no_collision :
    assert property (@(posedge i_clk) disable iff (!reset_done) !(write && read));
`endif
  end

  // Stage 1: RAM word, stage 2: sample and rotation table
  logic s1_valid_r;
  logic s1_last_r;
  logic s1_rotate_r;
  logic s1_odd_r;
  logic s1_ram_r;
  logic [K_W-1:0] s1_k_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= active_r;
      s1_last_r  <= block_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active_r) begin
      s1_rotate_r <= cur_r.rotate;
      s1_odd_r <= k_r[0];
      s1_ram_r <= rd_ram;
      s1_k_r <= k_r;
    end
  end

  function automatic logic signed [ROT_W-1:0] rot_entry(input logic [K_W-1:0] index);
    if (index[K_W-1]) begin
      return ACQ_ROT_SIN[HALF_POINT];
    end
    return ACQ_ROT_SIN[{1'b0, index[K_W-2:0]}];
  endfunction

  logic [WORD_W-1:0] word;
  logic signed [ROT_W-1:0] rot_cos;
  logic signed [ROT_W-1:0] rot_sin;

  assign word = rdata[s1_ram_r];

  // Both indices lie in 0 to 512. Index 512 is the peak of the table and is
  // decoded apart, so the table read stays inside its 512 lower entries.
  logic [K_W-1:0] sin_index;
  logic [K_W-1:0] cos_index;
  logic cos_negative;

  always_comb begin
    if (int'(s1_k_r) <= HALF_POINT) begin
      sin_index = s1_k_r;
      cos_index = K_W'(HALF_POINT) - s1_k_r;
      cos_negative = 1'b0;
    end else begin
      sin_index = K_W'(FFT_N - int'(s1_k_r));
      cos_index = s1_k_r - K_W'(HALF_POINT);
      cos_negative = 1'b1;
    end
    rot_sin = rot_entry(sin_index);
    rot_cos = cos_negative ? -rot_entry(cos_index) : rot_entry(cos_index);
  end

  logic s2_valid_r;
  logic s2_last_r;
  logic s2_rotate_r;
  bb_sample_t s2_sample_r;
  logic signed [ROT_W-1:0] s2_cos_r;
  logic signed [ROT_W-1:0] s2_sin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_last_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_last_r  <= s1_valid_r && s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_rotate_r <= s1_rotate_r;
      s2_sample_r <= s1_odd_r ? word[WORD_W/2+:WORD_W/2] : word[0+:WORD_W/2];
      s2_cos_r <= rot_cos;
      s2_sin_r <= rot_sin;
    end
  end

  // Stage 3: rotation products
  logic s3_valid_r;
  logic s3_last_r;
  logic s3_rotate_r;
  bb_sample_t s3_sample_r;
  logic signed [ROT_PRODUCT_W-1:0] s3_ic_r;
  logic signed [ROT_PRODUCT_W-1:0] s3_qs_r;
  logic signed [ROT_PRODUCT_W-1:0] s3_qc_r;
  logic signed [ROT_PRODUCT_W-1:0] s3_is_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_last_r  <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_last_r  <= s2_valid_r && s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_rotate_r <= s2_rotate_r;
      s3_sample_r <= s2_sample_r;
      s3_ic_r <= s2_sample_r.i * s2_cos_r;
      s3_qs_r <= s2_sample_r.q * s2_sin_r;
      s3_qc_r <= s2_sample_r.q * s2_cos_r;
      s3_is_r <= s2_sample_r.i * s2_sin_r;
    end
  end

  // Stage 4: sum, round and clamp
  function automatic logic signed [BB_W-1:0] round_clamp(
      input logic signed [ROT_PRODUCT_W:0] value);
    logic signed [ROT_PRODUCT_W:0] rounded;
    rounded = (value + (ROT_PRODUCT_W + 1)'(ROT_HALF)) >>> ROT_SHIFT;
    if (rounded > (ROT_PRODUCT_W + 1)'(BB_MAX)) begin
      return BB_W'(BB_MAX);
    end else if (rounded < -(ROT_PRODUCT_W + 1)'(BB_MAX)) begin
      return -BB_W'(BB_MAX);
    end
    return BB_W'(rounded);
  endfunction

  logic out_valid_r;
  logic out_last_r;
  bb_sample_t out_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_last_r   <= 1'b0;
      out_sample_r <= '0;
    end else begin
      out_valid_r <= s3_valid_r;
      out_last_r  <= s3_valid_r && s3_last_r;
      if (s3_valid_r) begin
        if (s3_rotate_r) begin
          out_sample_r.i <= round_clamp(
              (ROT_PRODUCT_W + 1)'(s3_ic_r) + (ROT_PRODUCT_W + 1)'(s3_qs_r)
          );
          out_sample_r.q <= round_clamp(
              (ROT_PRODUCT_W + 1)'(s3_qc_r) - (ROT_PRODUCT_W + 1)'(s3_is_r)
          );
        end else begin
          out_sample_r <= s3_sample_r;
        end
      end
    end
  end

  assign o_valid  = i_rst_n && out_valid_r;
  assign o_sample = out_sample_r;
  assign o_last   = i_rst_n && out_last_r;

  // The queue level is only read by an assertion
  logic unused_count;
  assign unused_count = ^queue_count;

  // Assertions
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!past_valid) i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  a_block_range :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    i_req_valid |-> (int'(i_req.block) < (i_req.half ? ACQ_HALF_MS : ACQ_MAX_MS)));

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    i_wr_valid |-> (int'(i_wr_index) < (i_wr_half ? ACQ_HALF_SAMPLES : 2 * ACQ_HALF_SAMPLES)));

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!reset_done) int'(queue_count) <= 2);

  a_stream_length :
  assert property (@(posedge i_clk) disable iff (!reset_done) o_last |-> o_valid);

  // Every block is exactly 1,024 samples, ended by o_last
  int streamed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      streamed <= 0;
    end else if (o_valid) begin
      streamed <= o_last ? 0 : streamed + 1;
    end
  end

  a_block_samples :
  assert property (@(posedge i_clk) disable iff (!reset_done) o_valid |-> (o_last == (streamed == FFT_N - 1)));
`endif

endmodule
