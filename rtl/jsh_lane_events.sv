// Lane events
//
// Dumps and latches leaving the lane datapath are formed into events and held
// in a small queue. A block reserves room for two events at its start, and its
// events are committed at its last sample or dropped if the block was
// abandoned. Per slot we count the committed events still queued, so the
// write-back waits until they have left.
module jsh_lane_events
  import jsh_pkg::*;
#(
    parameter int LANE = 0,
    parameter int NUM_SLOTS_LANE = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot dispatch and block start
    input  logic i_disp_fire,
    input  logic i_disp_slot,
    input  logic i_start,
    output logic o_room,

    // Context slots
    input ch_t                                 i_slot_ch        [NUM_SLOTS_LANE],
    input gen_t                                i_slot_gen       [NUM_SLOTS_LANE],
    // The half spacing of the configuration concerns only the datapath
    /* verilator lint_off UNUSEDSIGNAL */
    input ch_cfg_t                             i_slot_cfg       [NUM_SLOTS_LANE],
    /* verilator lint_on UNUSEDSIGNAL */
    input block_t                              i_slot_block     [NUM_SLOTS_LANE],
    input block_t                              i_slot_next_block[NUM_SLOTS_LANE],
    input block_t                              i_slot_apply_same[NUM_SLOTS_LANE],
    input block_t                              i_slot_apply_next[NUM_SLOTS_LANE],
    input latch_payload_t                      i_slot_latch     [NUM_SLOTS_LANE],
    input logic           [NUM_SLOTS_LANE-1:0] i_slot_abandon,

    // Sample leaving the datapath
    input logic                            i_end_valid,
    input logic                            i_end_bad,
    input logic          [BLOCK_SHIFT-1:0] i_end_offset,
    input logic                            i_end_first,
    input logic                            i_end_last,
    input logic                            i_end_latch,
    input logic                            i_end_slot,
    input logic                            i_end_dump,
    input logic          [    EPOCH_W-1:0] i_end_epoch,
    input corr_acc_t                       i_end_dump_acc,
    input blank_counts_t                   i_end_dump_blank,

    // Block results per slot
    output logic                        o_push_dump,
    output logic                        o_block_end,
    output block_t                      o_dump_apply_block,
    output logic   [NUM_SLOTS_LANE-1:0] o_drained,

    // Dumps and latches
    output logic   o_ev_valid,
    output event_t o_ev,
    input  logic   i_ev_ready
);

  localparam int EV_DEPTH = 4;
  localparam int EV_IDX_W = $clog2(EV_DEPTH);
  localparam int EV_PTR_W = EV_IDX_W + 1;
  localparam int EVENTS_PER_BLOCK = 2;

  typedef logic [EV_PTR_W-1:0] ev_ptr_t;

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
  logic [1:0] slot_pushed_r[NUM_SLOTS_LANE];
  ev_ptr_t slot_ev_left_r[NUM_SLOTS_LANE];

  // Event forming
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

  assign ev_free = (EV_PTR_W + 1)'(EV_DEPTH) - (EV_PTR_W + 1)'(ev_wr_r - ev_rd_r) - (EV_PTR_W + 1)'(ev_reserved_r);
  assign o_room = (ev_free >= (EV_PTR_W + 1)'(EVENTS_PER_BLOCK));

  // Events of the sample leaving the datapath
  assign push_dump = i_end_valid && !i_end_bad && i_end_dump;
  assign push_latch = i_end_valid && !i_end_bad && i_end_latch;
  assign ev_push = push_dump || push_latch;
  assign ev_push_count = 2'(push_dump) + 2'(push_latch);
  assign block_end = i_end_valid && i_end_last;
  assign end_pushed = slot_pushed_r[i_end_slot] + ev_push_count;
  assign end_gen = i_slot_gen[i_end_slot];
  assign end_band = i_slot_cfg[i_end_slot].band;
  assign end_nco_slot = i_slot_cfg[i_end_slot].slot;
  assign end_mode = i_slot_cfg[i_end_slot].mode;
  assign end_profile = i_slot_cfg[i_end_slot].profile;
  assign end_latch_payload = i_slot_latch[i_end_slot];

  always_comb begin
    ev_common = '0;
    ev_common.ch = i_slot_ch[i_end_slot];
    ev_common.gen = end_gen;
    ev_common.band = end_band;
    ev_common.slot = end_nco_slot;
    ev_common.mode = end_mode;
    ev_common.profile = end_profile;
    ev_common.reason = STOP_NONE;

    ev_dump = ev_common;
    ev_dump.kind = EV_DUMP;
    ev_dump.epoch = i_end_epoch;
    ev_dump.payload = i_end_dump_acc;
    ev_dump.blank = i_end_dump_blank;
    if (i_end_offset == '1) begin
      ev_dump.sample = {i_slot_next_block[i_end_slot], {BLOCK_SHIFT{1'b0}}};
      ev_dump.apply_block = i_slot_apply_next[i_end_slot];
    end else begin
      ev_dump.sample = {i_slot_block[i_end_slot], i_end_offset + 1'b1};
      ev_dump.apply_block = i_slot_apply_same[i_end_slot];
    end

    ev_latch = ev_common;
    ev_latch.kind = EV_LATCH;
    ev_latch.epoch = end_latch_payload.epoch;
    ev_latch.payload = {{LATCH_PAD_W{1'b0}}, end_latch_payload};
    ev_latch.sample = {i_slot_block[i_end_slot], i_end_offset};
  end

  assign o_push_dump = push_dump;
  assign o_block_end = block_end;
  assign o_dump_apply_block = ev_dump.apply_block;

  // Event queue with commit at block end
  assign ev_pop = o_ev_valid && i_ev_ready;
  assign ev_rd_nxt = ev_rd_r + ev_ptr_t'(ev_pop);

  always_comb begin
    ev_wr_nxt = ev_wr_r + ev_ptr_t'(ev_push_count);
    ev_commit_nxt = ev_commit_r;
    if (block_end) begin
      if (i_slot_abandon[i_end_slot]) begin
        ev_wr_nxt = ev_commit_r;
      end else begin
        ev_commit_nxt = ev_wr_nxt;
      end
    end
  end

  always_comb begin
    ev_reserved_nxt = ev_reserved_r;
    if (i_start) begin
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

  // Events per slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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

      if (i_disp_fire) begin
        slot_pushed_r[i_disp_slot]  <= '0;
        slot_ev_left_r[i_disp_slot] <= '0;
      end

      if (ev_push) begin
        slot_pushed_r[i_end_slot] <= end_pushed;
      end

      if (block_end) begin
        slot_ev_left_r[i_end_slot] <= ev_commit_nxt - ev_rd_nxt;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS_LANE; slot++) begin
      o_drained[slot] = (slot_ev_left_r[slot] == '0);
    end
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

  sidx_t chk_last_sample_r;
  logic  chk_last_dump_r;
  logic  chk_have_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_have_event_r <= 1'b0;
    end else begin
      if (i_end_valid && i_end_first) begin
        chk_have_event_r <= 1'b0;
      end
      if (ev_push) begin
        chk_have_event_r  <= 1'b1;
        chk_last_sample_r <= push_dump ? ev_dump.sample : ev_latch.sample;
        chk_last_dump_r   <= push_dump;
      end
    end
  end

  property p_event_order;
    @(posedge i_clk) disable iff (!reset_done)
      ev_push && chk_have_event_r && !(i_end_valid && i_end_first) |->
      (push_latch ? (ev_latch.sample > chk_last_sample_r || (ev_latch.sample == chk_last_sample_r && chk_last_dump_r))
                  : ev_dump.sample > chk_last_sample_r);
  endproperty
  a_event_order :
  assert property (p_event_order)
  else $error("lane %0d: events out of sample order", LANE);

  property p_ev_no_overflow;
    @(posedge i_clk) disable iff (!reset_done) ev_push |-> (ev_wr_r - ev_rd_r) + ev_ptr_t'(ev_push_count) <= ev_ptr_t'(EV_DEPTH);
  endproperty
  a_ev_no_overflow :
  assert property (p_ev_no_overflow)
  else $error("lane %0d: event queue overflow", LANE);

  property p_ev_stable;
    @(posedge i_clk) disable iff (!past_valid) o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
        o_ev
    );
  endproperty
  a_ev_stable :
  assert property (p_ev_stable)
  else $error("lane %0d: event changed before it was taken", LANE);
`endif

endmodule
