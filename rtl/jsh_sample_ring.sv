// Sample ring of one band: word assembly, write queue and the fixed access frame
//
// Formatted samples are packed eight to a word and queued for the two banks,
// which split the ring by word parity. Every bank follows the same 8-cycle
// frame, giving each lane one read slot and the writer one write slot and one
// spare slot, so nobody arbitrates. A word with dropped positions is merged
// with its old contents through the spare slot (read, merge, write), which
// keeps the dropped positions unchanged. The blank flags of a word sit in a
// small array beside each bank, which takes the same address in the same
// cycle, so flags and data always travel together.
module jsh_sample_ring
  import jsh_pkg::*;
#(
    // These shadow the package values on purpose, so a proof can shrink the ring
    /* verilator lint_off VARHIDDEN */
    parameter int RING_SAMPLES = jsh_pkg::RING_SAMPLES,
    parameter int BLOCK_SAMPLES = jsh_pkg::BLOCK_SAMPLES,
    /* verilator lint_on VARHIDDEN */
    parameter int QUEUE_DEPTH = 4,
    localparam int WORD_COUNT = RING_SAMPLES / SAMPLES_PER_WORD,
    localparam int ADDR_W = $clog2(WORD_COUNT),
    localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Formatted samples in index order
    input  logic                  i_valid,
    input  sample_t               i_sample,
    input  logic                  i_flag,
    input  sidx_t                 i_index,
    input  sidx_t                 i_next_index,
    input  logic                  i_gap,
    output logic    [LEVEL_W-1:0] o_queue_level,

    // Lane reads
    input  logic [NUM_LANES-1:0]                       i_rd_valid,
    input  logic [NUM_LANES-1:0][          ADDR_W-1:0] i_rd_addr,
    output logic [NUM_LANES-1:0]                       o_rd_ready,
    output logic [NUM_LANES-1:0]                       o_rd_data_valid,
    output logic [NUM_LANES-1:0][     RING_WORD_W-1:0] o_rd_data,
    output logic [NUM_LANES-1:0][SAMPLES_PER_WORD-1:0] o_rd_flags,

    output block_t o_writer_block
);

  localparam int NUM_BANKS = 2;
  localparam int BANK_WORDS = WORD_COUNT / NUM_BANKS;
  localparam int BANK_ADDR_W = ADDR_W - 1;
  localparam int BLOCK_SHIFT_P = $clog2(BLOCK_SAMPLES);
  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);
  localparam int WORD_IDX_W = SAMPLE_IDX_W - WORD_SHIFT;
  localparam int RING_BLOCKS_P = RING_SAMPLES / BLOCK_SAMPLES;
  localparam int RING_BLOCK_W = $clog2(RING_BLOCKS_P);
  localparam int WORDS_PER_BLOCK_W = BLOCK_SHIFT_P - WORD_SHIFT;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  // Frame positions, identical in every build
  localparam logic [2:0] WRITE_SLOT_BANK0 = 3'd4;
  localparam logic [2:0] WRITE_SLOT_BANK1 = 3'd0;
  localparam logic [2:0] MERGE_SLOT_BANK0 = 3'd6;
  localparam logic [2:0] MERGE_SLOT_BANK1 = 3'd2;
  localparam logic [2:0] LANE_BASE_BANK0 = 3'd0;
  localparam logic [2:0] LANE_BASE_BANK1 = 3'd4;

  // Data and flags of one word, as the banks store them
  typedef struct packed {
    logic [SAMPLES_PER_WORD-1:0] flags;
    logic [RING_WORD_W-1:0]      data;
  } word_t;

  typedef struct packed {
    logic [ADDR_W-1:0]           addr;
    word_t                       word;
    logic [SAMPLES_PER_WORD-1:0] mask;
    block_t                      resolve_block;
  } entry_t;

  typedef enum logic [1:0] {
    MERGE_IDLE = 2'd0,
    MERGE_CAPTURE = 2'd1,
    MERGE_READY = 2'd2
  } merge_state_e;

  function automatic block_t block_of_index(input sidx_t index);
    return block_t'(index >> BLOCK_SHIFT_P);
  endfunction

  function automatic logic [2:0] write_slot(input logic bank);
    return bank ? WRITE_SLOT_BANK1 : WRITE_SLOT_BANK0;
  endfunction

  function automatic logic [2:0] merge_slot(input logic bank);
    return bank ? MERGE_SLOT_BANK1 : MERGE_SLOT_BANK0;
  endfunction

  function automatic logic [2:0] lane_slot(input logic [1:0] lane, input logic bank);
    return (bank ? LANE_BASE_BANK1 : LANE_BASE_BANK0) + {1'b0, lane};
  endfunction

  logic                                                 live_r;
  logic         [                 2:0]                  frame_r;

  logic                                                 buf_valid_r;
  logic                                                 buf_valid_nxt;
  logic         [      WORD_IDX_W-1:0]                  buf_word_r;
  logic         [      WORD_IDX_W-1:0]                  buf_word_nxt;
  word_t                                                buf_data_r;
  word_t                                                buf_data_nxt;
  logic         [SAMPLES_PER_WORD-1:0]                  buf_mask_r;
  logic         [SAMPLES_PER_WORD-1:0]                  buf_mask_nxt;
  logic         [      WORD_IDX_W-1:0]                  in_word;
  logic         [      WORD_SHIFT-1:0]                  in_pos;
  logic                                                 same_word;

  entry_t       [     QUEUE_DEPTH-1:0]                  queue_r;
  logic         [           PTR_W-1:0]                  wr_ptr_r;
  logic         [           PTR_W-1:0]                  rd_ptr_r;
  logic         [         LEVEL_W-1:0]                  level_r;
  logic                                                 push_first;
  logic                                                 push_second;
  entry_t                                               first_entry;
  entry_t                                               second_entry;
  logic         [                 1:0]                  push_count;
  logic                                                 pop;

  entry_t                                               head;
  logic                                                 head_valid;
  logic                                                 head_bank;
  logic                                                 head_full;
  logic                                                 head_empty;
  merge_state_e                                         merge_r;
  word_t                                                old_r;
  word_t                                                merged;
  logic                                                 do_write;
  logic                                                 do_merge_read;
  block_t                                               writer_block_r;

  logic         [       NUM_BANKS-1:0]                  bank_en;
  logic         [       NUM_BANKS-1:0]                  bank_we;
  logic         [       NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  word_t        [       NUM_BANKS-1:0]                  bank_wdata;
  word_t        [       NUM_BANKS-1:0]                  bank_rdata;

  logic         [       NUM_LANES-1:0]                  lane_accept;
  logic         [       NUM_LANES-1:0]                  lane_issued_r;
  logic         [       NUM_LANES-1:0]                  lane_bank_r;
  logic         [       NUM_LANES-1:0]                  rd_data_valid_r;
  word_t        [       NUM_LANES-1:0]                  rd_data_r;

  // Ports open the second cycle after reset. The frame starts at 7 so that
  // its slot 0 is the first open cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= 1'b0;
      frame_r <= 3'd7;
    end else begin
      live_r  <= 1'b1;
      frame_r <= frame_r + 1'b1;
    end
  end

  // Word assembly
  assign in_word = i_index[SAMPLE_IDX_W-1:WORD_SHIFT];
  assign in_pos = i_index[WORD_SHIFT-1:0];
  assign same_word = buf_valid_r && (buf_word_r == in_word);

  always_comb begin
    buf_valid_nxt = buf_valid_r;
    buf_word_nxt = buf_word_r;
    buf_data_nxt = buf_data_r;
    buf_mask_nxt = buf_mask_r;
    push_first = 1'b0;
    push_second = 1'b0;
    first_entry = '0;
    second_entry = '0;

    if (i_valid) begin
      // A word left behind by a gap goes out as it is. With nothing
      // buffered, a gap still queues an empty entry so that the writer
      // block moves past the dropped samples in queue order.
      if (!same_word && (buf_valid_r || i_gap)) begin
        push_first = 1'b1;
        first_entry.addr = buf_word_r[ADDR_W-1:0];
        first_entry.word = buf_data_r;
        first_entry.mask = buf_valid_r ? buf_mask_r : '0;
        first_entry.resolve_block = block_of_index(i_index);
      end

      if (!same_word) begin
        buf_word_nxt = in_word;
        buf_mask_nxt = '0;
      end
      buf_data_nxt.data[SAMPLE_W*in_pos+:SAMPLE_W] = i_sample;
      buf_data_nxt.flags[in_pos] = i_flag;
      buf_mask_nxt[in_pos] = 1'b1;
      buf_valid_nxt = 1'b1;

      if (in_pos == WORD_SHIFT'(SAMPLES_PER_WORD - 1)) begin
        push_second = 1'b1;
        second_entry.addr = in_word[ADDR_W-1:0];
        second_entry.word = buf_data_nxt;
        second_entry.mask = buf_mask_nxt;
        second_entry.resolve_block = block_of_index(i_next_index);
        buf_valid_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_valid_r <= 1'b0;
      buf_word_r  <= '0;
      buf_mask_r  <= '0;
    end else begin
      buf_valid_r <= buf_valid_nxt;
      buf_word_r  <= buf_word_nxt;
      buf_mask_r  <= buf_mask_nxt;
    end
  end

  // Data needs no reset, the mask says which positions hold samples
  always_ff @(posedge i_clk) begin
    buf_data_r <= buf_data_nxt;
  end

  // Write queue, up to two pushes a cycle
  assign push_count = 2'(push_first) + 2'(push_second);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push_count);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      level_r  <= level_r + LEVEL_W'(push_count) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_first) begin
      queue_r[wr_ptr_r] <= first_entry;
    end
    if (push_second) begin
      queue_r[wr_ptr_r+PTR_W'(push_first)] <= second_entry;
    end
  end

  assign o_queue_level = level_r;

  // Writer, in queue order
  assign head = queue_r[rd_ptr_r];
  assign head_valid = (level_r != '0);
  assign head_bank = head.addr[0];
  assign head_full = &head.mask;
  assign head_empty = (head.mask == '0);

  always_comb begin
    for (int pos = 0; pos < SAMPLES_PER_WORD; pos++) begin
      merged.data[SAMPLE_W*pos+:SAMPLE_W] = head.mask[pos] ? head.word.data[SAMPLE_W*pos+:SAMPLE_W]
                                                           : old_r.data[SAMPLE_W*pos+:SAMPLE_W];
      merged.flags[pos] = head.mask[pos] ? head.word.flags[pos] : old_r.flags[pos];
    end
  end

  assign do_write = head_valid && (frame_r == write_slot(
      head_bank
  )) && (head_full || (merge_r == MERGE_READY));
  assign do_merge_read = head_valid && !head_full && !head_empty && (merge_r == MERGE_IDLE) &&
                         (frame_r == merge_slot(
      head_bank
  ));
  assign pop = do_write || (head_valid && head_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_r <= MERGE_IDLE;
      writer_block_r <= '0;
    end else begin
      unique case (merge_r)
        MERGE_IDLE: if (do_merge_read) merge_r <= MERGE_CAPTURE;
        MERGE_CAPTURE: merge_r <= MERGE_READY;
        default: if (do_write) merge_r <= MERGE_IDLE;
      endcase
      if (pop) begin
        writer_block_r <= head.resolve_block;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_r == MERGE_CAPTURE) begin
      old_r <= bank_rdata[head_bank];
    end
  end

  assign o_writer_block = writer_block_r;

  // Lane slots
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_rd_ready[lane]  = live_r && (frame_r == lane_slot(2'(lane), i_rd_addr[lane][0]));
      lane_accept[lane] = o_rd_ready[lane] && i_rd_valid[lane];
    end
  end

  // Bank ports, one owner per slot
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_en[bank] = 1'b0;
      bank_we[bank] = 1'b0;
      bank_addr[bank] = '0;
      bank_wdata[bank] = '0;
      if ((do_write || do_merge_read) && (head_bank == 1'(bank))) begin
        bank_en[bank] = 1'b1;
        bank_we[bank] = do_write;
        bank_addr[bank] = head.addr[ADDR_W-1:1];
        bank_wdata[bank] = head_full ? head.word : merged;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_accept[lane] && (i_rd_addr[lane][0] == 1'(bank))) begin
          bank_en[bank]   = 1'b1;
          bank_addr[bank] = i_rd_addr[lane][ADDR_W-1:1];
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    jsh_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(RING_WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(bank_wdata[bank].data),
        .o_rdata(bank_rdata[bank].data)
    );

    jsh_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(SAMPLES_PER_WORD)
    ) u_flags (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(bank_wdata[bank].flags),
        .o_rdata(bank_rdata[bank].flags)
    );
  end

  // Read data two cycles after acceptance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_issued_r   <= '0;
      rd_data_valid_r <= '0;
    end else begin
      lane_issued_r   <= lane_accept;
      rd_data_valid_r <= lane_issued_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_accept[lane]) begin
        lane_bank_r[lane] <= i_rd_addr[lane][0];
      end
      if (lane_issued_r[lane]) begin
        rd_data_r[lane] <= bank_rdata[lane_bank_r[lane]];
      end
    end
  end

  assign o_rd_data_valid = rd_data_valid_r;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_rd_data[lane]  = rd_data_r[lane].data;
      o_rd_flags[lane] = rd_data_r[lane].flags;
    end
  end

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  initial begin
    assert (RING_RD_LATENCY == 2);
    assert (BLOCK_SAMPLES % SAMPLES_PER_WORD == 0);
    assert (RING_SAMPLES % (2 * BLOCK_SAMPLES) == 0);
    assert (2 ** PTR_W == QUEUE_DEPTH);
    assert (NUM_LANES <= 4);
  end

  // Queue never overflows or underflows
  assert property (@(posedge i_clk) disable iff (!reset_done)
    (level_r + LEVEL_W'(push_count)) <= LEVEL_W'(QUEUE_DEPTH));
  assert property (@(posedge i_clk) disable iff (!reset_done) pop |-> head_valid);

  // At most one owner per bank and cycle
  logic [NUM_BANKS-1:0][NUM_LANES:0] owners;
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owners[bank][NUM_LANES] = (do_write || do_merge_read) && (head_bank == 1'(bank));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        owners[bank][lane] = lane_accept[lane] && (i_rd_addr[lane][0] == 1'(bank));
      end
    end
  end
  assert property (@(posedge i_clk) disable iff (!reset_done) $onehot0(
      owners[0]
  ) && $onehot0(
      owners[1]
  ));

  // A flagged sample arrives with codes 0
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid && i_flag |-> i_sample == '0);

  // Samples arrive in index order, and only a gap leaves a word early
  assert property (@(posedge i_clk) disable iff (!reset_done)
    i_valid && buf_valid_r && !same_word |-> i_gap);
  assert property (@(posedge i_clk) disable iff (!reset_done)
    i_valid && same_word |-> !buf_mask_r[in_pos]);
  assert property (@(posedge i_clk) disable iff (!reset_done)
    i_valid && !buf_valid_r && !i_gap |-> (in_pos == '0));

  // Blocks below the writer block are complete: every write lands in it
  assert property (@(posedge i_clk) disable iff (!reset_done)
    do_write |-> (head.addr[ADDR_W-1:WORDS_PER_BLOCK_W] ==
                  writer_block_r[RING_BLOCK_W-1:0]));

  // The writer block never moves back
  assert property (@(posedge i_clk) disable iff (!past_valid) writer_block_r >= $past(
      writer_block_r
  ));

  // No lane is served in reset or the cycle after
  assert property (@(posedge i_clk) !live_r |-> (lane_accept == '0));
`endif

endmodule
