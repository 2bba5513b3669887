// Event FIFO with round-robin merge of the scheduler and the lanes
//
// The scheduler (start and stop events) and every lane (dumps and latches)
// offer events here, and one of them is taken into the event FIFO per cycle.
// A source sees ready only in the cycle its event is written, which tells a
// lane when the last event of its block is in the FIFO and its context may go
// back. The FIFO is deep enough never to fill at an admitted load, and a full
// FIFO stalls the sources and fires an assertion.
module jsh_event_merge
  import jsh_pkg::*;
#(
    parameter int NUM_SOURCES = NUM_LANES + 1,
    parameter int DEPTH = (NUM_CHANNELS > 16) ? 128 : 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sources: index 0 is the scheduler, 1.. are the lanes
    input  logic   [NUM_SOURCES-1:0] i_src_valid,
    input  event_t [NUM_SOURCES-1:0] i_src_event,
    output logic   [NUM_SOURCES-1:0] o_src_ready,

    // Chain head
    output logic   o_ev_valid,
    output event_t o_ev,
    input  logic   i_ev_ready,

    output logic [$clog2(DEPTH):0] o_level
);

  localparam int SRC_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;

  logic   [SRC_W-1:0] priority_r;
  logic   [SRC_W-1:0] priority_nxt;
  logic   [SRC_W-1:0] grant;
  logic               grant_valid;
  logic               fifo_ready;
  logic               push;
  event_t             grant_event;

  // Round-robin pick, the lowest requester at or above the priority pointer
  // and otherwise the lowest requester overall
  logic   [SRC_W-1:0] grant_upper;
  logic   [SRC_W-1:0] grant_lower;
  logic               found_upper;

  always_comb begin
    grant_upper = '0;
    grant_lower = '0;
    found_upper = 1'b0;
    grant_valid = 1'b0;
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      if (i_src_valid[source]) begin
        grant_lower = SRC_W'(source);
        grant_valid = 1'b1;
        if (source >= int'(priority_r)) begin
          grant_upper = SRC_W'(source);
          found_upper = 1'b1;
        end
      end
    end
    grant = found_upper ? grant_upper : grant_lower;
  end

  assign push = grant_valid && fifo_ready;

  // Granted event, selected over constant indices so no read can pass the array end
  always_comb begin
    grant_event = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (int'(grant) == source) begin
        grant_event = i_src_event[source];
      end
    end
  end

  always_comb begin
    o_src_ready = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (push && int'(grant) == source) begin
        o_src_ready[source] = 1'b1;
      end
    end
  end

  always_comb begin
    priority_nxt = priority_r;
    if (push) begin
      priority_nxt = (int'(grant) == NUM_SOURCES - 1) ? '0 : grant + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_r <= '0;
    end else begin
      priority_r <= priority_nxt;
    end
  end

  // Event FIFO
  jsh_sync_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (EVENT_W),
      .USE_RAM(1)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_valid),
      .i_data (grant_event),
      .o_ready(fifo_ready),
      .o_valid(o_ev_valid),
      .o_data (o_ev),
      .i_ready(i_ev_ready),
      .o_count(o_level)
  );

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;

  // Only the reset edge itself matters to these properties
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  property p_priority_range;
    @(posedge i_clk) disable iff (!reset_done) int'(priority_r) < NUM_SOURCES;
  endproperty
  a_priority_range :
  assert property (p_priority_range);

  property p_never_full;
    @(posedge i_clk) disable iff (!reset_done) grant_valid |-> fifo_ready;
  endproperty
  a_never_full :
  assert property (p_never_full)
  else $error("event FIFO full: a lane stalled");

  property p_one_grant;
    @(posedge i_clk) disable iff (!reset_done) $onehot0(
        o_src_ready
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_grant_valid;
    @(posedge i_clk) disable iff (!reset_done) (o_src_ready & ~i_src_valid) == '0;
  endproperty
  a_grant_valid :
  assert property (p_grant_valid);

  // Every granted event reaches the head once and in grant order (formal/event_merge)
  event_t granted[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted.delete();
    end else begin
      if (o_ev_valid && i_ev_ready) void'(granted.pop_front());
      if (push) granted.push_back(grant_event);
    end
  end

  a_merge_in_order :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    o_ev_valid && i_ev_ready |-> granted.size() > 0 && o_ev == granted[0]);
  a_merge_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!reset_done) granted.size() == int'(o_level));
`endif

endmodule
