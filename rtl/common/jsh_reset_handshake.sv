// One side of the reset handshake between two clock domains
//
// A local reset starts an episode in which this side raises busy, waits for the
// peer's echo of req to read low, raises req and waits for the echo to read high,
// then drops req and waits for the echo to read low again. Busy stays high for the
// whole episode, so the peer, which holds itself while it sees busy, is held at
// some point after our last reset, however short that reset was. o_hold is the
// effective reset of the local logic, high in our own reset, in our episode and
// while the peer is busy.
module jsh_reset_handshake (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_sync_rst_n,
    output logic o_busy,
    output logic o_req,
    output logic o_echo,
    input  logic i_peer_busy,
    input  logic i_peer_req,
    input  logic i_peer_echo,
    output logic o_hold,
    output logic o_sync_hold
);

  typedef enum logic [1:0] {
    HS_IDLE  = 2'd0,
    HS_FLUSH = 2'd1,
    HS_REQ   = 2'd2,
    HS_DROP  = 2'd3
  } hs_state_e;

  hs_state_e state_r;
  hs_state_e state_nxt;
  logic      busy_r;
  logic      req_r;
  logic      ack;
  logic      peer_busy;

  // Peer levels
  // These synchronizers reset to one, so a local reset can only delay a
  // handshake or hold us longer, never finish one early. Their own reset must
  // be low at the last edge of every local reset, so that an episode always
  // starts from ones.
  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .i_clk  (i_clk),
      .i_rst_n(i_sync_rst_n),
      .i_data (i_peer_echo),
      .o_data (ack)
  );

  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_echo (
      .i_clk  (i_clk),
      .i_rst_n(i_sync_rst_n),
      .i_data (i_peer_req),
      .o_data (o_echo)
  );

  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_busy (
      .i_clk  (i_clk),
      .i_rst_n(i_sync_rst_n),
      .i_data (i_peer_busy),
      .o_data (peer_busy)
  );

  // Episode
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      HS_IDLE:  state_nxt = HS_IDLE;
      HS_FLUSH: if (!ack) state_nxt = HS_REQ;
      HS_REQ:   if (ack) state_nxt = HS_DROP;
      HS_DROP:  if (!ack) state_nxt = HS_IDLE;
      default:  state_nxt = HS_FLUSH;
    endcase
    if (!i_rst_n) begin
      state_nxt = HS_FLUSH;
    end
  end

  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
    busy_r  <= (state_nxt != HS_IDLE);
    req_r   <= (state_nxt == HS_REQ);
  end

  assign o_busy = busy_r;
  assign o_req  = req_r;
  // Hold, and the same without i_rst_n for the local synchronizers
  assign o_hold = !i_rst_n || busy_r || peer_busy;
  assign o_sync_hold = !i_sync_rst_n || busy_r || peer_busy;

  // Handshake invariants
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

  a_req_in_busy :
  assert property (@(posedge i_clk) disable iff (!reset_done) req_r |-> busy_r);
  a_hold_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_hold);
  a_hold_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> o_hold);

  // The synchronizer reset lies inside the local reset and ends with it
  a_sync_reset_inside :
  assert property (@(posedge i_clk) !i_sync_rst_n |-> !i_rst_n);
  a_sync_reset_last :
  assert property (@(posedge i_clk) !i_rst_n && i_sync_rst_n |=> !i_rst_n);
`endif

endmodule
