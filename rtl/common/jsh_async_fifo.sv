// Dual-clock FIFO with Gray-coded pointers and a flush on either reset
//
// The storage is a flop array written on the write clock and read through a
// show-ahead mux on the read clock. Each side runs a reset handshake with the
// other, and a reset of either side holds both sides until both pointers are
// back at zero, which empties the FIFO. A held side accepts no transfer.
module jsh_async_fifo #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8
) (
    // Write side
    input  logic             i_wclk,
    input  logic             i_wrst_n,
    input  logic             i_wsync_rst_n,
    input  logic             i_wvalid,
    input  logic [WIDTH-1:0] i_wdata,
    output logic             o_wready,
    output logic             o_wfull,
    output logic             o_wflush,

    // Read side
    input  logic             i_rclk,
    input  logic             i_rrst_n,
    output logic             o_rvalid,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_rready,
    output logic             o_rempty,
    output logic             o_rflush
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // Reset handshake
  logic w_busy;
  logic w_req;
  logic w_echo;
  logic w_hold;
  logic w_sync_hold;
  logic r_busy;
  logic r_req;
  logic r_echo;
  logic r_hold;

  // The write side has a second reset for its synchronizers alone. A reset
  // port can then hold the side from its first low edge and still reach the
  // synchronizer flops only through a copy registered once, because the
  // layout estimate would judge the port against their crossing bound.
  jsh_reset_handshake u_write_handshake (
      .i_clk       (i_wclk),
      .i_rst_n     (i_wrst_n),
      .i_sync_rst_n(i_wsync_rst_n),
      .o_busy      (w_busy),
      .o_req       (w_req),
      .o_echo      (w_echo),
      .i_peer_busy (r_busy),
      .i_peer_req  (r_req),
      .i_peer_echo (r_echo),
      .o_hold      (w_hold),
      .o_sync_hold (w_sync_hold)
  );

  // The read side's synchronizers share its reset and hold
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_handshake u_read_handshake (
      .i_clk       (i_rclk),
      .i_rst_n     (i_rrst_n),
      .i_sync_rst_n(i_rrst_n),
      .o_busy      (r_busy),
      .o_req       (r_req),
      .o_echo      (r_echo),
      .i_peer_busy (w_busy),
      .i_peer_req  (w_req),
      .i_peer_echo (w_echo),
      .o_hold      (r_hold),
      .o_sync_hold ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Storage
  logic [WIDTH-1:0] mem_r           [DEPTH];

  // Read pointers
  logic [PTR_W-1:0] rptr_bin_r;
  logic [PTR_W-1:0] rptr_gray_r;
  logic [PTR_W-1:0] rptr_bin_nxt;
  logic [PTR_W-1:0] rptr_gray_nxt;
  logic [PTR_W-1:0] wptr_gray_rsync;
  logic             rempty_r;
  logic             pop;

  // Write side
  logic [PTR_W-1:0] wptr_bin_r;
  logic [PTR_W-1:0] wptr_gray_r;
  logic [PTR_W-1:0] wptr_bin_nxt;
  logic [PTR_W-1:0] wptr_gray_nxt;
  logic [PTR_W-1:0] rptr_gray_wsync;
  logic             wfull_r;
  logic             push;

  // Reset without i_wrst_n, like the handshake's synchronizers
  jsh_sync #(
      .WIDTH(PTR_W)
  ) u_sync_rptr (
      .i_clk  (i_wclk),
      .i_rst_n(!w_sync_hold),
      .i_data (rptr_gray_r),
      .o_data (rptr_gray_wsync)
  );

  assign push = i_wvalid && o_wready;
  assign wptr_bin_nxt = wptr_bin_r + PTR_W'(push);
  assign wptr_gray_nxt = bin_to_gray(wptr_bin_nxt);

  always_ff @(posedge i_wclk) begin
    if (w_hold) begin
      wptr_bin_r  <= '0;
      wptr_gray_r <= '0;
      wfull_r     <= 1'b0;
    end else begin
      wptr_bin_r  <= wptr_bin_nxt;
      wptr_gray_r <= wptr_gray_nxt;
      wfull_r     <= (wptr_gray_nxt == {~rptr_gray_wsync[PTR_W-1-:2], rptr_gray_wsync[PTR_W-3:0]});
    end
  end

  always_ff @(posedge i_wclk) begin
    if (push) begin
      mem_r[wptr_bin_r[ADDR_W-1:0]] <= i_wdata;
    end
  end

  assign o_wfull  = wfull_r;
  assign o_wready = !wfull_r && !w_hold;
  assign o_wflush = w_hold;

  // Read side
  jsh_sync #(
      .WIDTH(PTR_W)
  ) u_sync_wptr (
      .i_clk  (i_rclk),
      .i_rst_n(!r_hold),
      .i_data (wptr_gray_r),
      .o_data (wptr_gray_rsync)
  );

  assign pop = o_rvalid && i_rready;
  assign rptr_bin_nxt = rptr_bin_r + PTR_W'(pop);
  assign rptr_gray_nxt = bin_to_gray(rptr_bin_nxt);

  always_ff @(posedge i_rclk) begin
    if (r_hold) begin
      rptr_bin_r  <= '0;
      rptr_gray_r <= '0;
      rempty_r    <= 1'b1;
    end else begin
      rptr_bin_r  <= rptr_bin_nxt;
      rptr_gray_r <= rptr_gray_nxt;
      rempty_r    <= (rptr_gray_nxt == wptr_gray_rsync);
    end
  end

  assign o_rempty = rempty_r;
  assign o_rvalid = !rempty_r && !r_hold;
  assign o_rdata  = mem_r[rptr_bin_r[ADDR_W-1:0]];
  assign o_rflush = r_hold;

  // Parameter checks
  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("jsh_async_fifo needs a power-of-two depth of at least 4");
  end

  // Pointer and handshake invariants
`ifndef SYNTHESIS
  logic [PTR_W-1:0] wfill;
  logic [PTR_W-1:0] rfill;
  assign wfill = wptr_bin_r - gray_to_bin(rptr_gray_wsync);
  assign rfill = gray_to_bin(wptr_gray_rsync) - rptr_bin_r;

  // The hold is sampled with the pointers. An asynchronous disable would also
  // pass the edge at which a hold begins, where the pointers still step.
  a_wgray_step :
  assert property (@(posedge i_wclk) !w_hold |-> $onehot0(wptr_gray_r ^ wptr_gray_nxt));
  a_rgray_step :
  assert property (@(posedge i_rclk) !r_hold |-> $onehot0(rptr_gray_r ^ rptr_gray_nxt));
  a_wfill_range :
  assert property (@(posedge i_wclk) !w_hold |-> int'(wfill) <= DEPTH);
  a_rfill_range :
  assert property (@(posedge i_rclk) !r_hold |-> int'(rfill) <= DEPTH);
  a_no_push_full :
  assert property (@(posedge i_wclk) push |-> !wfull_r && (int'(wfill) < DEPTH));
  a_no_pop_empty :
  assert property (@(posedge i_rclk) pop |-> (rfill != '0));
  a_no_push_held :
  assert property (@(posedge i_wclk) w_hold |-> !o_wready);
  a_no_pop_held :
  assert property (@(posedge i_rclk) r_hold |-> !o_rvalid);
  a_rvalid_holds :
  assert property (@(posedge i_rclk) disable iff (r_hold)
    o_rvalid && !i_rready |=> o_rvalid || r_hold);
  a_rdata_stable :
  assert property (@(posedge i_rclk) disable iff (r_hold)
    o_rvalid && !i_rready ##1 !r_hold |-> $stable(
      o_rdata
  ));

  // Each entry carries the number of words written before it since the flush, and the
  // reader must see them in sequence: nothing lost, repeated or reordered (formal/async_fifo)
  int unsigned written;
  int unsigned read;
  int unsigned entry_number[DEPTH];

  always_ff @(posedge i_wclk) begin
    if (w_hold) begin
      written <= 0;
    end else if (push) begin
      entry_number[wptr_bin_r[ADDR_W-1:0]] <= written;
      written <= written + 1;
    end
  end

  always_ff @(posedge i_rclk) begin
    if (r_hold) begin
      read <= 0;
    end else if (pop) begin
      read <= read + 1;
    end
  end

  a_read_in_order :
  assert property (@(posedge i_rclk) disable iff (r_hold) pop |-> entry_number[rptr_bin_r[ADDR_W-1:0]] == read);
`endif

endmodule
