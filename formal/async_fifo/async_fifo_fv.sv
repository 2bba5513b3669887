// Async FIFO of four entries between two free clocks, with resets of either side in traffic
`ifdef JSH_FV_INDUCTION
module step_watch (
    input  logic wclk,
    input  logic rclk,
    output logic wclk_r,
    output logic rclk_r
);
endmodule
`endif

module async_fifo_fv (
    input logic wclk,
    input logic rclk,
    input logic wreset,
    input logic rreset,
    input logic wvalid,
    input logic rready
);

  localparam int DEPTH = 4;
  localparam int WIDTH = 5;

  // Each side is reset at its first edge and then whenever the environment asks.
  // The write side gets its reset as the sample input gives it: the port and a
  // copy registered once, which has no initial value, and the copy alone for
  // the synchronizers.
  logic wstarted = 1'b0;
  logic rstarted = 1'b0;
  logic wreset_r = 1'b0;
  logic rreset_r = 1'b0;
  logic wport_n;
  logic wport_n_r;
  logic wrst_n;
  logic wsync_rst_n;
  logic rrst_n;

  always_ff @(posedge wclk) begin
    wstarted <= 1'b1;
    wreset_r <= wreset;
    wport_n_r <= wport_n;
  end
  always_ff @(posedge rclk) begin
    rstarted <= 1'b1;
    rreset_r <= rreset;
  end
  assign wport_n = wstarted && !wreset_r;
  assign wrst_n = wport_n && wport_n_r;
  assign wsync_rst_n = wport_n_r;
  assign rrst_n = rstarted && !rreset_r;

  // The writer sends its sequence number since the last flush
  logic [WIDTH-1:0] sent_r;
  logic [WIDTH-1:0] received_r;
  logic wready;
  logic wfull;
  logic wflush;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic rempty;
  logic rflush;

  jsh_async_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_wclk       (wclk),
      .i_wrst_n     (wrst_n),
      .i_wsync_rst_n(wsync_rst_n),
      .i_wvalid     (wvalid),
      .i_wdata      (sent_r),
      .o_wready     (wready),
      .o_wfull      (wfull),
      .o_wflush     (wflush),
      .i_rclk       (rclk),
      .i_rrst_n     (rrst_n),
      .o_rvalid     (rvalid),
      .o_rdata      (rdata),
      .i_rready     (rready),
      .o_rempty     (rempty),
      .o_rflush     (rflush)
  );

  always_ff @(posedge wclk) begin
    if (wflush) sent_r <= '0;
    else if (wvalid && wready) sent_r <= sent_r + 1'b1;
  end

  always_ff @(posedge rclk) begin
    if (rflush) received_r <= '0;
    else if (rvalid && rready) received_r <= received_r + 1'b1;
  end

  // Every word read is the next one written since the flush: none lost, repeated or reordered
  a_in_order :
  assert property (@(posedge rclk) !rstarted || !(rvalid && rready) || rdata == received_r);

  // Reachability: a full FIFO, and words read after a write-side reset
  logic wrapped = 1'b0;
  logic flushed = 1'b0;
  always_ff @(posedge wclk) if (!wrst_n && wstarted) flushed <= 1'b1;
  always_ff @(posedge rclk) if (flushed && rvalid && rready && rdata == 5'd2) wrapped <= 1'b1;

  // Reachability: words read after a power-up with the copy high at the first edge
  logic copy_late = 1'b0;
  logic late_read = 1'b0;
  always_ff @(posedge wclk) if (!wstarted && wport_n_r) copy_late <= 1'b1;
  always_ff @(posedge rclk) if (copy_late && rvalid && rready && rdata == 5'd2) late_read <= 1'b1;

  c_full :
  cover property (@(posedge wclk) wstarted && wfull);
  c_read_after_flush :
  cover property (@(posedge rclk) wrapped);
  c_read_after_late_copy :
  cover property (@(posedge rclk) late_read);

`ifdef JSH_FV_INDUCTION
  // Every step moves a clock. A step without an edge changes no flop, so leaving such steps
  // out loses no behaviour, and it lets k steps of induction span k edges.
  logic wclk_r, rclk_r;
  step_watch u_step_watch (.wclk(wclk), .rclk(rclk), .wclk_r(wclk_r), .rclk_r(rclk_r));
  always_comb begin
    m_clock_moves: assume (wclk != wclk_r || rclk != rclk_r);
  end

  function automatic logic [2:0] to_gray(input logic [2:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [2:0] to_bin(input logic [2:0] gray);
    return {gray[2], gray[2] ^ gray[1], gray[2] ^ gray[1] ^ gray[0]};
  endfunction

  localparam logic [1:0] HS_IDLE = 2'd0;
  localparam logic [1:0] HS_FLUSH = 2'd1;
  localparam logic [1:0] HS_REQ = 2'd2;
  localparam logic [1:0] HS_DROP = 2'd3;

  // The write side's synchronizers are reset at its first edge only if the copy powers up
  // low, and otherwise at the second. Until then the write side is in reset, but its echo
  // stage shifts once, so the read side can see two values from it that mean nothing.
  logic wsynced = 1'b0;
  always_ff @(posedge wclk) if (!wsync_rst_n) wsynced <= 1'b1;

  // Per side: hold and reset before the last edge, the last two edges out of synchronizer
  // reset, and whether the samples of the other side in each synchronizer stage were taken
  // after that side's synchronizers were first reset (a sample taken in reset counts, since
  // it is the reset value). The read side also tracks samples taken after the write side's
  // first edge, from which on the write side's echo moves.
  logic write_held_r, read_held_r, write_reset_r, read_reset_r;
  logic write_sync_held_r, write_sync_reset_r;
  logic [1:0] write_saw_read, read_saw_write, read_saw_edge, write_ran, read_ran;
  always_ff @(posedge wclk) begin
    write_held_r <= dut.w_hold;
    write_sync_held_r <= dut.w_sync_hold;
    write_reset_r <= !wrst_n;
    write_sync_reset_r <= !wsync_rst_n;
    write_saw_read <= wsync_rst_n ? {write_saw_read[0], rstarted} : 2'b11;
    write_ran <= {write_ran[0] && wsync_rst_n, wsync_rst_n};
  end
  always_ff @(posedge rclk) begin
    read_held_r <= dut.r_hold;
    read_reset_r <= !rrst_n;
    read_saw_write <= rrst_n ? {read_saw_write[0], wsynced} : 2'b11;
    read_saw_edge <= rrst_n ? {read_saw_edge[0], wstarted} : 2'b11;
    read_ran <= {read_ran[0] && rrst_n, rrst_n};
  end

  logic [2:0] write_ptr, read_ptr, read_seen0, read_seen1, write_seen0, write_seen1;
  logic [1:0] write_state, read_state, write_ack, read_ack, write_echo, read_echo;
  logic [1:0] write_sees_busy, read_sees_busy;
  logic write_busy, read_busy;
  assign write_ptr = dut.wptr_bin_r;
  assign read_ptr = dut.rptr_bin_r;
  assign read_seen0 = to_bin(dut.u_sync_rptr.stage_r[0]);
  assign read_seen1 = to_bin(dut.u_sync_rptr.stage_r[1]);
  assign write_seen0 = to_bin(dut.u_sync_wptr.stage_r[0]);
  assign write_seen1 = to_bin(dut.u_sync_wptr.stage_r[1]);
  assign write_state = dut.u_write_handshake.state_r;
  assign read_state = dut.u_read_handshake.state_r;
  assign write_ack = dut.u_write_handshake.u_sync_ack.stage_r;
  assign read_ack = dut.u_read_handshake.u_sync_ack.stage_r;
  assign write_echo = dut.u_write_handshake.u_sync_echo.stage_r;
  assign read_echo = dut.u_read_handshake.u_sync_echo.stage_r;
  assign write_sees_busy = dut.u_write_handshake.u_sync_busy.stage_r;
  assign read_sees_busy = dut.u_read_handshake.u_sync_busy.stage_r;
  assign write_busy = dut.w_busy;
  assign read_busy = dut.r_busy;

  // Distances in the read window and in the writer's view of it
  logic [2:0] level_seen1, level_seen0, level, seen1_to_seen0, seen1_to_read, seen1_to_write;
  assign level_seen1 = write_seen1 - read_ptr;
  assign level_seen0 = write_seen0 - read_ptr;
  assign level = write_ptr - read_ptr;
  assign seen1_to_seen0 = read_seen0 - read_seen1;
  assign seen1_to_read = read_ptr - read_seen1;
  assign seen1_to_write = write_ptr - read_seen1;

  function automatic logic words_in_order(input logic [2:0] count);
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < 4; j++) begin
      if (3'(j) < count && dut.mem_r[2'(read_ptr + 3'(j))] != received_r + 5'(j)) ok = 1'b0;
    end
    return ok;
  endfunction

  // The last write edge reset the state alone, so the next one resets the synchronizers too
  logic write_port_only;
  assign write_port_only = write_reset_r && !write_sync_reset_r;

  logic both_started, read_free, write_free;
  assign both_started = wsynced && rstarted;
  assign read_free = both_started && rrst_n && !read_busy && !read_sees_busy[1] && !read_held_r;
  assign write_free = both_started && wrst_n && !write_busy && !write_sees_busy[1] && !write_held_r;

  always_comb begin
    // The write side between its first edge and the first reset of its synchronizers
    l_wsynced: assert (!wsynced || wstarted);
    if (wstarted && !wsynced) begin
      l_wfirst: assert (!wport_n_r && write_reset_r && write_held_r && write_state == HS_FLUSH &&
                        write_busy && !dut.w_req && write_ptr == '0 && dut.wptr_gray_r == '0 &&
                        !dut.wfull_r && sent_r == '0);
    end

    // Each side on its own
    if (wsynced) begin
      l_wgray: assert (dut.wptr_gray_r == to_gray(write_ptr));
      l_wsent: assert (sent_r[2:0] == write_ptr);
      l_whs: assert (write_busy == (write_state != HS_IDLE) && dut.w_req == (write_state == HS_REQ));
      l_whold: assert (!write_held_r || (write_ptr == '0 && !dut.wfull_r && sent_r == '0));
      l_wsync_hold: assert (!write_sync_held_r || (read_seen0 == '0 && read_seen1 == '0));
      l_wholds: assert (write_held_r == (write_reset_r || write_sync_held_r));
      l_wrst: assert (!write_reset_r || write_state == HS_FLUSH);
      l_wsync_rst: assert (!write_sync_reset_r || (write_reset_r && write_ack == '1 &&
                                                   write_echo == '1 && write_sees_busy == '1));
      l_wport: assert (!write_reset_r || write_sync_reset_r || !wport_n_r);
      l_wsaw: assert (write_saw_read == '1 || (write_busy && write_state != HS_DROP));
      l_wsaw_frozen: assert (!(write_saw_read == '0 && write_ran == '1) ||
                             (write_ack[0] == write_ack[1] && write_echo[0] == write_echo[1] &&
                              write_sees_busy[0] == write_sees_busy[1]));
      l_wsaw_order: assert (write_saw_read[0] || (write_ran[0] && write_saw_read[1] == !write_ran[1]));
      l_wran_reset: assert (write_ran[1] || (write_state == HS_FLUSH && write_ack[1] &&
                                             write_echo[1] && write_sees_busy[1]));
      l_wsaw_req: assert (write_state != HS_REQ || ((write_saw_read[0] || write_ack == '0) &&
                          (write_saw_read[1] || !write_ack[1])));
      l_wran: assert (write_ran[0] == !write_sync_reset_r &&
                      (write_ran == '1 || write_state == HS_FLUSH));
      l_wbusy_held: assert (!write_busy || write_held_r);
    end
    if (rstarted) begin
      l_rgray: assert (dut.rptr_gray_r == to_gray(read_ptr));
      l_rrecv: assert (received_r[2:0] == read_ptr);
      l_rhs: assert (read_busy == (read_state != HS_IDLE) && dut.r_req == (read_state == HS_REQ));
      l_rhold: assert (!read_held_r || (read_ptr == '0 && dut.rempty_r && write_seen0 == '0 &&
                                        write_seen1 == '0 && received_r == '0));
      l_rrst: assert (!read_reset_r || (read_state == HS_FLUSH && read_ack == '1 &&
                                        read_echo == '1 && read_sees_busy == '1));
      l_rsaw: assert (read_saw_write == '1 || read_busy);
      l_rsaw_drop: assert (read_state != HS_DROP || (read_saw_edge == '1 &&
                           (read_saw_write[0] || read_ack[0]) && (read_saw_write[1] || read_ack[1])));
      l_rsaw_frozen: assert (!(read_saw_write == '0 && read_ran == '1 &&
                               read_saw_edge[0] == read_saw_edge[1]) ||
                             (read_ack[0] == read_ack[1] && read_echo[0] == read_echo[1] &&
                              read_sees_busy[0] == read_sees_busy[1]));
      l_rsaw_order: assert (read_saw_write[0] || (read_ran[0] && read_saw_write[1] == !read_ran[1]));
      l_rsaw_edge_order: assert (read_saw_edge[0] ||
                                 (read_ran[0] && read_saw_edge[1] == !read_ran[1]));
      l_rsaw_edge: assert ((read_saw_write & ~read_saw_edge) == '0);
      l_rran_reset: assert (read_ran[1] || (read_state == HS_FLUSH && read_ack[1] &&
                                            read_echo[1] && read_sees_busy[1]));
      l_rsaw_req: assert (read_state != HS_REQ || ((read_saw_edge[0] || read_ack == '0) &&
                          (read_saw_edge[1] || !read_ack[1])));
      l_rran: assert (read_ran[0] == !read_reset_r && (read_ran == '1 || read_state == HS_FLUSH));
      l_rbusy_held: assert (!read_busy || read_held_r);
    end

    // A side alone, before the other's first edge, samples frozen values and cannot finish
    // its episode
    if (wsynced && !rstarted) begin
      l_write_alone: assert (write_saw_read == ~write_ran && write_busy && write_state != HS_DROP &&
                             (write_ack[0] == read_echo[1] || !write_ran[0]) &&
                             (write_ack[1] == read_echo[1] || !write_ran[1]) &&
                             (write_state != HS_REQ || !read_echo[1]));
    end
    if (rstarted && !wstarted) begin
      l_read_alone: assert (read_saw_write == ~read_ran && read_busy && read_state != HS_DROP &&
                            (read_ack[0] == write_echo[1] || !read_ran[0]) &&
                            (read_ack[1] == write_echo[1] || !read_ran[1]) &&
                            (read_state != HS_REQ || !write_echo[1]));
    end

    // The read side while the write side's echo holds its second meaningless value
    if (rstarted && wstarted && !wsynced) begin
      l_read_first: assert (read_saw_write == ~read_ran && read_busy &&
                            (read_ack[0] == write_echo[1] || !read_ran[0] || !read_saw_edge[0]) &&
                            (read_ack[1] == write_echo[1] || !read_ran[1] || !read_saw_edge[1]) &&
                            (!read_echo[0] || !read_ran[0] || !read_saw_edge[0]) &&
                            (!read_echo[1] || !read_ran[1] || !read_saw_edge[1]) &&
                            (read_sees_busy[0] || !read_ran[0] || !read_saw_edge[0]) &&
                            (read_sees_busy[1] || !read_ran[1] || !read_saw_edge[1]));
    end

    // A request seen by the peer comes with busy
    if (wstarted && rstarted) begin
      l_wreq_busy0: assert (!read_saw_write[0] || !read_echo[0] || read_sees_busy[0]);
      l_wreq_busy1: assert (!read_saw_write[1] || !read_echo[1] || read_sees_busy[1]);
    end
    if (both_started) begin
      l_rreq_busy0: assert (!write_saw_read[0] || !write_echo[0] || write_sees_busy[0]);
      l_rreq_busy1: assert (!write_saw_read[1] || !write_echo[1] || write_sees_busy[1]);
    end

    // Progress of each side's episode, as the other side has seen it
    if (both_started) begin
      l_wflush_seen: assert (!(write_state == HS_FLUSH && write_ack != '1 && read_echo[1]) ||
                             read_sees_busy[0] || write_port_only);
      l_wreq_seen: assert (!(write_state == HS_REQ && (read_echo[1] || write_ack != '0)) ||
                           read_sees_busy[0]);
      l_wdrop_seen: assert (write_state != HS_DROP || read_sees_busy[0]);
      l_wpeer_moved: assert (!(write_busy && !write_reset_r && write_ack[0] != read_echo[1]) ||
                             read_sees_busy[0]);
      l_wpeer_moved2: assert (!(write_busy && write_ran == '1 && write_ack[1] != write_ack[0]) ||
                              write_port_only ||
                              read_sees_busy[0]);
      l_wdrop_flushed: assert (!(write_state == HS_DROP && !(read_echo[1] && write_ack == '1)) ||
                               read_held_r);
      l_rflush_seen: assert (!(read_state == HS_FLUSH && read_ack != '1 && write_echo[1]) ||
                             write_sees_busy[0]);
      l_rreq_seen: assert (!(read_state == HS_REQ && (write_echo[1] || read_ack != '0)) ||
                           write_sees_busy[0]);
      l_rdrop_seen: assert (read_state != HS_DROP || write_sees_busy[0]);
      l_rpeer_moved: assert (!(read_busy && !read_reset_r && read_ack[0] != write_echo[1]) ||
                             write_sees_busy[0]);
      l_rpeer_moved2: assert (!(read_busy && read_ran == '1 && read_ack[1] != read_ack[0]) ||
                              write_sees_busy[0]);
      l_rdrop_flushed: assert (!(read_state == HS_DROP && !(write_echo[1] && read_ack == '1)) ||
                               write_held_r);
    end

    // The read side's own window
    if (read_free) begin
      l_rwindow: assert (level_seen1 <= 3'd4 && words_in_order(level_seen1));
      l_rwindow0: assert (read_sees_busy[0] || (level_seen1 <= level_seen0 && level_seen0 <= 3'd4 &&
                                                words_in_order(level_seen0)));
      l_rempty: assert (dut.rempty_r || level_seen1 != '0);
    end

    // The write side's own view of the read pointer
    if (write_free) begin
      l_wwindow: assert (seen1_to_write <= 3'd4 &&
                         (write_sees_busy[0] || seen1_to_seen0 <= seen1_to_write));
      l_wfull: assert (dut.wfull_r || seen1_to_write != 3'd4);
    end

    // Both sides free and linked: the read window reaches the write pointer
    if (read_free && write_free && read_sees_busy == '0 && write_sees_busy == '0) begin
      l_link: assert (level_seen1 <= level_seen0 && level_seen0 <= level && level <= 3'd4 &&
                      words_in_order(level) && sent_r == received_r + 5'(level) &&
                      seen1_to_seen0 <= seen1_to_read && seen1_to_read <= seen1_to_write);
    end

    // Tails of an episode: the side that ran it is free while the other still sees it busy
    if (both_started) begin
      l_rtail_shape: assert (read_busy || write_sees_busy != 2'b01);
      l_wtail_shape: assert (write_busy || read_sees_busy != 2'b01);
      l_rtail: assert (read_busy || write_busy ||
                       (write_sees_busy == '0 && !(write_held_r && read_sees_busy == '0)) ||
                       (write_held_r && write_ptr == '0 && read_ptr == '0 && received_r == '0 &&
                        write_seen0 == '0 && write_seen1 == '0 && read_seen0 == '0 &&
                        read_seen1 == '0));
      l_wtail: assert (write_busy || read_busy ||
                       (read_sees_busy == '0 && !(read_held_r && write_sees_busy == '0)) ||
                       (read_held_r && read_ptr == '0 && received_r == '0 && write_seen0 == '0 &&
                        write_seen1 == '0 && read_seen0 == '0 && read_seen1 == '0 &&
                        dut.rempty_r && sent_r == 5'(write_ptr) && write_ptr <= 3'd4 &&
                        words_in_order(write_ptr)));
    end
  end

  // Reachability: words read after a read-side reset
  logic read_flushed = 1'b0;
  logic read_wrapped = 1'b0;
  always_ff @(posedge rclk) begin
    if (!rrst_n && rstarted) read_flushed <= 1'b1;
    if (read_flushed && rvalid && rready && rdata == 5'd2) read_wrapped <= 1'b1;
  end

  c_read_after_read_flush :
  cover property (@(posedge rclk) read_wrapped);
`endif

endmodule
