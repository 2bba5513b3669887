// Lane ring fetch
//
// The fetch reads the ring words of each block in slot order, as soon as a
// slot holds a context and the word buffer has room for the words in flight.
// A word read once the band's writer has reached the block's overwrite point
// comes back marked bad, and the lane abandons that block. Each word keeps
// the blank flags of its samples beside it.
module jsh_lane_fetch
  import jsh_pkg::*;
#(
    parameter int LANE = 0,
    parameter int NUM_SLOTS_LANE = 2,
    parameter int BUF_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Context slots
    input logic   [NUM_SLOTS_LANE-1:0] i_slot_valid,
    input logic   [NUM_SLOTS_LANE-1:0] i_slot_fetched,
    input logic   [        BAND_W-1:0] i_slot_band     [NUM_SLOTS_LANE],
    input block_t                      i_slot_block    [NUM_SLOTS_LANE],
    input block_t                      i_slot_overwrite[NUM_SLOTS_LANE],

    // Last word of a slot requested, and late reads
    output logic              o_fetched,
    output logic              o_fetched_slot,
    output logic              o_req_accept,
    output logic              o_req_late,
    output logic              o_req_slot,
    output logic [BAND_W-1:0] o_req_band,

    // Ring reads per band
    output logic   [NUM_BANDS-1:0]                         o_rd_valid,
    output logic   [NUM_BANDS-1:0][$clog2(RING_WORDS)-1:0] o_rd_addr,
    input  logic   [NUM_BANDS-1:0]                         i_rd_ready,
    input  logic   [NUM_BANDS-1:0]                         i_rd_data_valid,
    input  logic   [NUM_BANDS-1:0][       RING_WORD_W-1:0] i_rd_data,
    input  logic   [NUM_BANDS-1:0][  SAMPLES_PER_WORD-1:0] i_rd_flags,
    input  block_t [NUM_BANDS-1:0]                         i_writer_block,

    // Word buffer
    input  logic                        i_pop,
    output logic [ $clog2(BUF_DEPTH):0] o_count,
    output logic [     RING_WORD_W-1:0] o_word,
    output logic [SAMPLES_PER_WORD-1:0] o_word_flags,
    output logic                        o_word_bad
);

  localparam int BLOCK_WORDS = BLOCK_SAMPLES / SAMPLES_PER_WORD;
  localparam int WORD_IDX_W = $clog2(BLOCK_WORDS);
  localparam int RING_ADDR_W = $clog2(RING_WORDS);
  localparam int RING_BLOCK_W = RING_ADDR_W - WORD_IDX_W;
  localparam int BUF_IDX_W = $clog2(BUF_DEPTH);
  localparam int BUF_CNT_W = BUF_IDX_W + 1;

  typedef logic [BUF_CNT_W-1:0] buf_cnt_t;

  function automatic int band_index(input logic [BAND_W-1:0] band);
    return (NUM_BANDS > 1) ? int'(band) : 0;
  endfunction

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
  logic [SAMPLES_PER_WORD-1:0] buf_flags_r[BUF_DEPTH];
  logic [BUF_DEPTH-1:0] buf_bad_r;
  logic [BUF_IDX_W-1:0] buf_head_r;
  logic [BUF_IDX_W-1:0] buf_tail_r;
  buf_cnt_t buf_count_r;

  // Ring request
  assign can_fetch = i_slot_valid[rd_slot_r] && !i_slot_fetched[rd_slot_r];

  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < RING_RD_LATENCY; stage++) begin
      inflight = inflight + buf_cnt_t'(ret_valid_r[stage]);
    end
  end

  assign fetch_occupancy = buf_count_r + inflight + buf_cnt_t'(req_valid_r);
  assign req_accept = req_valid_r && i_rd_ready[band_index(req_band_r)];
  assign req_late = i_writer_block[band_index(req_band_r)] >= i_slot_overwrite[req_slot_r];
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
      req_band_r <= i_slot_band[rd_slot_r];
      req_addr_r <= {i_slot_block[rd_slot_r][RING_BLOCK_W-1:0], rd_word_r};
      req_slot_r <= rd_slot_r;
    end
    ret_bad_r  <= {ret_bad_r[RING_RD_LATENCY-2:0], req_late};
    ret_band_r <= {ret_band_r[RING_RD_LATENCY-2:0], req_band_r};
  end

  assign o_fetched = req_load && rd_word_r == WORD_IDX_W'(BLOCK_WORDS - 1);
  assign o_fetched_slot = rd_slot_r;
  assign o_req_accept = req_accept;
  assign o_req_late = req_late;
  assign o_req_slot = req_slot_r;
  assign o_req_band = req_band_r;

  // Word buffer
  assign ret_push = ret_valid_r[RING_RD_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_head_r  <= '0;
      buf_tail_r  <= '0;
      buf_count_r <= '0;
    end else begin
      if (ret_push) begin
        buf_tail_r <= buf_tail_r + 1'b1;
      end
      if (i_pop) begin
        buf_head_r <= buf_head_r + 1'b1;
      end
      buf_count_r <= buf_count_r + buf_cnt_t'(ret_push) - buf_cnt_t'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_push) begin
      buf_data_r[buf_tail_r]  <= i_rd_data[band_index(ret_band_r[RING_RD_LATENCY-1])];
      buf_flags_r[buf_tail_r] <= i_rd_flags[band_index(ret_band_r[RING_RD_LATENCY-1])];
      buf_bad_r[buf_tail_r]   <= ret_bad_r[RING_RD_LATENCY-1];
    end
  end

  assign o_count = buf_count_r;
  assign o_word = buf_data_r[buf_head_r];
  assign o_word_flags = buf_flags_r[buf_head_r];
  assign o_word_bad = buf_bad_r[buf_head_r];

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

  property p_buf_no_overflow;
    @(posedge i_clk) disable iff (!reset_done) ret_push |-> buf_count_r < buf_cnt_t'(BUF_DEPTH) || i_pop;
  endproperty
  a_buf_no_overflow :
  assert property (p_buf_no_overflow)
  else $error("lane %0d: word buffer overflow", LANE);

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_ring_checks
    property p_rd_stable;
      @(posedge i_clk) disable iff (!past_valid) o_rd_valid[band] && !i_rd_ready[band] |=> o_rd_valid[band] && $stable(
          o_rd_addr[band]
      );
    endproperty
    a_rd_stable :
    assert property (p_rd_stable)
    else $error("lane %0d: ring request dropped or changed before acceptance", LANE);

    property p_rd_latency;
      @(posedge i_clk) disable iff (!reset_done) i_rd_data_valid[band] == (ret_push && band_index(
          ret_band_r[RING_RD_LATENCY-1]
      ) == band);
    endproperty
    a_rd_latency :
    assert property (p_rd_latency)
    else $error("lane %0d: ring data not at the fixed read latency", LANE);
  end
`endif

endmodule
