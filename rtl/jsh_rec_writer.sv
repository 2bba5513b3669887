// Record FIFO and record ring writer
//
// Records arrive whole into a 512-word FIFO, and their lengths into a side
// queue so that we can admit one record at a time against the room left in
// the ring. Admitted words are written in INCR bursts of up to 16 beats that
// stop at every 4 KB boundary and at the ring end, and RING_WR moves past a
// record only once every burst holding it has an OKAY response. An error
// response stops the writer, which lets the bursts in flight finish and then
// discards and counts every record until software clears the status.
module jsh_rec_writer
  import jsh_pkg::*;
#(
    parameter int FIFO_WORDS = 512,
    parameter int MAX_BEATS = 16,
    parameter int PTR_W = 22
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring configuration, in 8-byte words where not stated
    input logic [AXI_ADDR_W-1:0] i_base,
    input logic [     PTR_W-1:0] i_size,
    input logic [     PTR_W-1:0] i_rd,
    input logic [          24:0] i_threshold_bytes,
    input logic                  i_reset_pointers,
    input logic                  i_clear_stop,

    // Record words from the former
    input  logic                        i_push,
    input  logic [           REC_W-1:0] i_push_data,
    input  logic                        i_push_end,
    input  logic [                 3:0] i_push_len,
    input  logic                        i_former_busy,
    output logic [$clog2(FIFO_WORDS):0] o_room,

    // Status
    output logic [PTR_W-1:0] o_wr,
    output logic             o_stopped,
    output logic             o_busy,
    output logic [      1:0] o_last_bresp,
    output logic [      1:0] o_drop_count,
    output logic             o_irq_axi_error,
    output logic             o_irq_threshold,

    // Write source of the AXI master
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

  localparam int FILL_W = $clog2(FIFO_WORDS) + 1;
  localparam int LEN_DEPTH = FIFO_WORDS / REC_STATUS_WORDS;
  localparam int INFLIGHT_DEPTH = 64;
  localparam int BURST_DEPTH = 8;
  localparam int BEAT_W = $clog2(MAX_BEATS);
  localparam int OUT_W = $clog2(BURST_DEPTH) + 1;
  localparam int WORDS_PER_4K = 4096 / (AXI_DATA_W / 8);

  typedef enum logic [1:0] {
    WS_RUN = 2'd0,
    WS_STOPPING = 2'd1,
    WS_STOPPED = 2'd2
  } writer_state_e;

  typedef enum logic [1:0] {
    IS_IDLE = 2'd0,
    IS_CALC = 2'd1,
    IS_ADDR = 2'd2
  } issue_state_e;

  writer_state_e state_r;
  issue_state_e  issue_state_r;

  // Pointer arithmetic modulo the ring size
  function automatic logic [PTR_W-1:0] ring_add(
      input logic [PTR_W-1:0] ptr, input logic [PTR_W-1:0] step, input logic [PTR_W-1:0] size);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + {1'b0, step};
    return (sum >= {1'b0, size}) ? PTR_W'(sum - {1'b0, size}) : PTR_W'(sum);
  endfunction

  // Word FIFO and record lengths
  logic                       word_ready;
  logic                       word_valid;
  logic [          REC_W-1:0] word_head;
  logic                       word_pop;
  logic [         FILL_W-1:0] word_count;
  logic [         FILL_W-1:0] fill_r;
  logic                       len_ready;
  logic                       len_valid;
  logic [                3:0] len_head;
  logic                       len_pop;
  logic [$clog2(LEN_DEPTH):0] len_count;

  jsh_sync_fifo #(
      .DEPTH  (FIFO_WORDS),
      .WIDTH  (REC_W),
      .USE_RAM(1)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .i_data (i_push_data),
      .o_ready(word_ready),
      .o_valid(word_valid),
      .o_data (word_head),
      .i_ready(word_pop),
      .o_count(word_count)
  );

  jsh_sync_fifo #(
      .DEPTH  (LEN_DEPTH),
      .WIDTH  (4),
      .USE_RAM(1)
  ) u_lengths (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push_end),
      .i_data (i_push_len),
      .o_ready(len_ready),
      .o_valid(len_valid),
      .o_data (len_head),
      .i_ready(len_pop),
      .o_count(len_count)
  );

  // Room is counted here so that it never depends on the FIFO's output timing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= fill_r + FILL_W'(i_push) - FILL_W'(word_pop && word_valid);
    end
  end

  assign o_room = FILL_W'(FIFO_WORDS) - fill_r;

  // Admission against the ring
  logic [               PTR_W-1:0] admit_ptr_r;
  logic [               PTR_W-1:0] free_r;
  logic                            admit_hold_r;
  logic                            admit;
  logic                            inflight_ready;
  logic                            inflight_valid;
  logic [                     3:0] inflight_head;
  logic                            inflight_pop;
  logic [$clog2(INFLIGHT_DEPTH):0] inflight_count;
  logic [              FILL_W-1:0] pending_r;

  // Free words keeping one word unused. The count is a cycle old, so we
  // admit at most every other cycle.
  logic [                 PTR_W:0] free_diff;
  logic [               PTR_W-1:0] free_wrapped;
  logic [               PTR_W-1:0] free_words;

  // Minus the pointer minus one is its complement, which saves an add
  assign free_diff = {1'b0, i_rd} + {1'b1, ~admit_ptr_r};
  assign free_wrapped = i_rd + i_size + ~admit_ptr_r;
  assign free_words = free_diff[PTR_W] ? free_wrapped : PTR_W'(free_diff);

  assign admit = (state_r == WS_RUN) && len_valid && !admit_hold_r && inflight_ready && (i_size != '0)
                 && (free_r >= PTR_W'(len_head));
  assign len_pop = admit || ((state_r == WS_STOPPED) && len_valid);

  jsh_sync_fifo #(
      .DEPTH  (INFLIGHT_DEPTH),
      .WIDTH  (4),
      .USE_RAM(0)
  ) u_inflight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(admit),
      .i_data (len_head),
      .o_ready(inflight_ready),
      .o_valid(inflight_valid),
      .o_data (inflight_head),
      .i_ready(inflight_pop),
      .o_count(inflight_count)
  );

  // Burst issue
  logic [            PTR_W-1:0] issue_ptr_r;
  logic [       AXI_ADDR_W-1:0] issue_addr_r;
  logic [            PTR_W-1:0] to_end_r;
  logic [             BEAT_W:0] burst_beats_r;
  logic [             BEAT_W:0] burst_beats;
  logic [                  9:0] to_boundary;
  logic                         aw_valid_r;
  logic                         aw_fire;
  logic                         wq_ready;
  logic                         wq_valid;
  logic [           BEAT_W-1:0] wq_head;
  logic                         wq_pop;
  logic [$clog2(BURST_DEPTH):0] wq_count;
  logic                         bq_ready;
  logic                         bq_valid;
  logic [           BEAT_W-1:0] bq_head;
  logic [$clog2(BURST_DEPTH):0] bq_count;
  logic [            OUT_W-1:0] outstanding_r;

  assign to_boundary = 10'(WORDS_PER_4K) - 10'(issue_addr_r[11:3]);
  assign aw_fire = aw_valid_r && i_aw_ready;

  always_comb begin
    burst_beats = (BEAT_W + 1)'(MAX_BEATS);
    if (pending_r < FILL_W'(burst_beats)) begin
      burst_beats = (BEAT_W + 1)'(pending_r);
    end
    if (to_boundary < 10'(burst_beats)) begin
      burst_beats = (BEAT_W + 1)'(to_boundary);
    end
    if (to_end_r < PTR_W'(burst_beats)) begin
      burst_beats = (BEAT_W + 1)'(to_end_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_state_r <= IS_IDLE;
      issue_addr_r <= '0;
      to_end_r <= '0;
      burst_beats_r <= '0;
      aw_valid_r <= 1'b0;
    end else begin
      unique case (issue_state_r)
        IS_IDLE: begin
          if ((state_r == WS_RUN) && (pending_r != '0) && wq_ready && bq_ready) begin
            issue_addr_r <= i_base + {{(AXI_ADDR_W - PTR_W - 3) {1'b0}}, issue_ptr_r, 3'b000};
            to_end_r <= i_size - issue_ptr_r;
            issue_state_r <= IS_CALC;
          end
        end
        IS_CALC: begin
          if (state_r == WS_RUN) begin
            burst_beats_r <= burst_beats;
            aw_valid_r <= 1'b1;
            issue_state_r <= IS_ADDR;
          end else begin
            issue_state_r <= IS_IDLE;
          end
        end
        IS_ADDR: begin
          if (i_aw_ready) begin
            aw_valid_r <= 1'b0;
            issue_state_r <= IS_IDLE;
          end
        end
        default: issue_state_r <= IS_IDLE;
      endcase
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw.addr  = issue_addr_r;
  assign o_aw.len   = AXI_LEN_W'(burst_beats_r - 1'b1);

  jsh_sync_fifo #(
      .DEPTH  (BURST_DEPTH),
      .WIDTH  (BEAT_W),
      .USE_RAM(0)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_fire),
      .i_data (BEAT_W'(burst_beats_r - 1'b1)),
      .o_ready(wq_ready),
      .o_valid(wq_valid),
      .o_data (wq_head),
      .i_ready(wq_pop),
      .o_count(wq_count)
  );

  jsh_sync_fifo #(
      .DEPTH  (BURST_DEPTH),
      .WIDTH  (BEAT_W),
      .USE_RAM(0)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_fire),
      .i_data (BEAT_W'(burst_beats_r - 1'b1)),
      .o_ready(bq_ready),
      .o_valid(bq_valid),
      .o_data (bq_head),
      .i_ready(i_b_valid),
      .o_count(bq_count)
  );

  // Write data straight from the FIFO head
  logic [BEAT_W-1:0] beat_r;
  logic              w_fire;

  assign o_w_valid = wq_valid && word_valid;
  assign o_w_data = word_head;
  assign o_w_last = (beat_r == wq_head);
  assign w_fire = o_w_valid && i_w_ready;
  assign wq_pop = w_fire && o_w_last;
  assign word_pop = w_fire || ((state_r == WS_STOPPED) && word_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (w_fire) begin
      beat_r <= o_w_last ? '0 : beat_r + 1'b1;
    end
  end

  // Responses and retirement
  logic [FILL_W-1:0] responded_r;
  logic              b_error;
  logic              b_good;
  logic              retire;
  logic [ PTR_W-1:0] wr_r;
  logic              advanced_r;
  logic              check_fill_r;
  logic [   PTR_W:0] fill_diff_r;
  logic [ PTR_W-1:0] fill_wrapped_r;
  logic [ PTR_W-1:0] fill_words;
  logic              clear_pending_r;
  logic [       1:0] last_bresp_r;
  logic              irq_error_r;
  logic              irq_threshold_r;
  logic              quiet;

  assign b_error = i_b_valid && i_b_resp[1];
  assign b_good = i_b_valid && !i_b_resp[1] && (state_r == WS_RUN);
  assign retire = (state_r == WS_RUN) && inflight_valid && (responded_r >= FILL_W'(inflight_head));
  assign inflight_pop = retire || ((state_r == WS_STOPPED) && inflight_valid);
  assign quiet = (issue_state_r == IS_IDLE) && (outstanding_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WS_RUN;
      admit_ptr_r <= '0;
      issue_ptr_r <= '0;
      wr_r <= '0;
      free_r <= '0;
      admit_hold_r <= 1'b1;
      pending_r <= '0;
      responded_r <= '0;
      outstanding_r <= '0;
      advanced_r <= 1'b0;
      check_fill_r <= 1'b0;
      fill_diff_r <= '0;
      fill_wrapped_r <= '0;
      clear_pending_r <= 1'b0;
      last_bresp_r <= 2'b00;
      irq_error_r <= 1'b0;
      irq_threshold_r <= 1'b0;
    end else begin
      free_r <= free_words;
      admit_hold_r <= admit || i_reset_pointers;

      if (admit) begin
        admit_ptr_r <= ring_add(admit_ptr_r, PTR_W'(len_head), i_size);
      end
      if (aw_fire) begin
        issue_ptr_r <= ring_add(issue_ptr_r, PTR_W'(burst_beats_r), i_size);
      end
      pending_r <= pending_r + (admit ? FILL_W'(len_head) : '0) - (aw_fire ? FILL_W'(burst_beats_r) : '0);
      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(i_b_valid);
      responded_r <= responded_r + (b_good ? FILL_W'(bq_head) + 1'b1 : '0)
                     - (retire ? FILL_W'(inflight_head) : '0);
      if (retire) begin
        wr_r <= ring_add(wr_r, PTR_W'(inflight_head), i_size);
      end

      // Threshold check two cycles after the pointer moves. Both ring
      // distances are registered and the sign picks one in the next cycle.
      advanced_r <= retire;
      check_fill_r <= advanced_r;
      fill_diff_r <= {1'b0, wr_r} - {1'b0, i_rd};
      fill_wrapped_r <= wr_r + i_size - i_rd;
      irq_threshold_r <= check_fill_r && (i_threshold_bytes != '0)
                         && ({fill_words, 3'b000} >= (PTR_W + 3)'(i_threshold_bytes));

      // Error stop and recovery
      irq_error_r <= 1'b0;
      if (i_clear_stop && state_r != WS_RUN) begin
        clear_pending_r <= 1'b1;
      end
      unique case (state_r)
        WS_RUN: begin
          if (b_error) begin
            state_r <= WS_STOPPING;
            irq_error_r <= 1'b1;
            last_bresp_r <= i_b_resp;
          end
        end
        WS_STOPPING: begin
          if (quiet && !aw_fire) begin
            state_r <= WS_STOPPED;
          end
        end
        WS_STOPPED: begin
          pending_r   <= '0;
          responded_r <= '0;
          admit_ptr_r <= wr_r;
          issue_ptr_r <= wr_r;
          if (clear_pending_r && (len_count == '0) && (inflight_count == '0) && (fill_r == '0) && !i_former_busy
              && !i_push) begin
            state_r <= WS_RUN;
            clear_pending_r <= 1'b0;
            admit_hold_r <= 1'b1;
          end
        end
        default: state_r <= WS_RUN;
      endcase

      if (i_reset_pointers) begin
        admit_ptr_r <= '0;
        issue_ptr_r <= '0;
        wr_r <= '0;
      end
    end
  end

  assign fill_words = fill_diff_r[PTR_W] ? fill_wrapped_r : PTR_W'(fill_diff_r);
  assign o_wr = wr_r;
  assign o_stopped = (state_r != WS_RUN);
  assign o_busy = (fill_r != '0) || (inflight_count != '0) || !quiet;
  assign o_last_bresp = last_bresp_r;
  assign o_drop_count = 2'(len_valid && state_r == WS_STOPPED) + 2'(inflight_valid && state_r == WS_STOPPED);
  assign o_irq_axi_error = irq_error_r;
  assign o_irq_threshold = irq_threshold_r;

  // These counts are only read by assertions
  logic unused_counts;
  assign unused_counts = ^{word_count, wq_count, bq_count};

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

  property p_push_has_room;
    @(posedge i_clk) disable iff (!reset_done) i_push |-> word_ready && fill_r < FILL_W'(FIFO_WORDS);
  endproperty
  a_push_has_room :
  assert property (p_push_has_room);

  property p_fill_matches_fifo;
    @(posedge i_clk) disable iff (!reset_done) fill_r == FILL_W'(word_count);
  endproperty
  a_fill_matches_fifo :
  assert property (p_fill_matches_fifo);

  property p_burst_queues_agree;
    @(posedge i_clk) disable iff (!reset_done) wq_count <= bq_count && int'(bq_count) == int'(outstanding_r);
  endproperty
  a_burst_queues_agree :
  assert property (p_burst_queues_agree);

  property p_length_has_room;
    @(posedge i_clk) disable iff (!reset_done) i_push_end |-> len_ready;
  endproperty
  a_length_has_room :
  assert property (p_length_has_room);

  property p_aw_held;
    @(posedge i_clk) disable iff (!past_valid) o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
        o_aw
    );
  endproperty
  a_aw_held :
  assert property (p_aw_held);

  property p_w_held;
    @(posedge i_clk) disable iff (!past_valid) o_w_valid && !i_w_ready |=> o_w_valid && $stable(
        {o_w_data, o_w_last}
    );
  endproperty
  a_w_held :
  assert property (p_w_held);

  property p_burst_limits;
    @(posedge i_clk) disable iff (!reset_done)
      o_aw_valid |-> (int'(o_aw.len) < MAX_BEATS)
                     && (int'(o_aw.addr[11:0]) + (int'(o_aw.len) + 1) * (AXI_DATA_W / 8) <= 4096)
                     && (PTR_W'(int'(issue_ptr_r) + int'(o_aw.len) + 1) <= i_size);
  endproperty
  a_burst_limits :
  assert property (p_burst_limits);

  property p_response_expected;
    @(posedge i_clk) disable iff (!reset_done) i_b_valid |-> bq_valid && outstanding_r != '0;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_pending_in_fifo;
    @(posedge i_clk) disable iff (!reset_done) state_r == WS_RUN |-> pending_r <= fill_r;
  endproperty
  a_pending_in_fifo :
  assert property (p_pending_in_fifo);

  property p_pointers_in_ring;
    @(posedge i_clk) disable iff (!reset_done)
      i_size != '0 |-> wr_r < i_size && admit_ptr_r < i_size && issue_ptr_r < i_size;
  endproperty
  a_pointers_in_ring :
  assert property (p_pointers_in_ring);
`endif

endmodule
