// Dual-clock FIFO: random traffic, backpressure and resets of each side in mid-traffic
module tb_async_fifo;

  localparam int DEPTH = 16;
  localparam int WIDTH = 32;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PEER_RESET_EDGES = 4;

  logic wclk = 1'b0;
  logic rclk = 1'b0;
  realtime w_half = 12.5;
  realtime r_half = 1.5;
  always #(w_half) wclk = ~wclk;
  always #(r_half) rclk = ~rclk;

  logic wrst_n;
  logic wrst_n_r;
  logic wvalid;
  logic [WIDTH-1:0] wdata;
  logic wready;
  logic wfull;
  logic wflush;
  logic rrst_n;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic rready;
  logic rempty;
  logic rflush;

  // Write reset as the sample input drives it
  always @(posedge wclk) wrst_n_r <= wrst_n;

  jsh_async_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_wclk       (wclk),
      .i_wrst_n     (wrst_n && wrst_n_r),
      .i_wsync_rst_n(wrst_n_r),
      .i_wvalid     (wvalid),
      .i_wdata      (wdata),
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

  // Shared state of the test
  typedef enum int {
    PHASE_TRAFFIC,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_e;

  phase_e phase = PHASE_DRAIN;
  int errors = 0;
  int write_percent = 50;
  int read_percent = 50;
  int reset_odds = 300;

  // An item accepted before a moment when both sides were held is flushed
  int flush_epoch = 0;
  bit both_held = 1'b0;
  int epoch_of[int];
  int next_seq = 0;
  int last_read = -1;
  int reads = 0;
  int flushed = 0;
  int w_resets = 0;
  int r_resets = 0;
  int w_full_cycles = 0;
  int peer_checks = 0;
  int w_flush_ends = 0;

  always @(wflush, rflush) begin
    if (wflush === 1'b1 && rflush === 1'b1) begin
      if (!both_held) flush_epoch++;
      both_held = 1'b1;
    end else begin
      both_held = 1'b0;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Reset of one side as seen by the other: edges of the other clock since the
  // reset was first sampled
  bit w_reset_sampled = 1'b0;
  bit r_reset_sampled = 1'b0;
  int r_edges_since_w_reset = 0;
  int w_edges_since_r_reset = 0;

  always @(posedge wclk) begin
    w_reset_sampled <= !wrst_n;
    w_edges_since_r_reset <= r_reset_sampled ? w_edges_since_r_reset + 1 : 0;
  end

  always @(posedge rclk) begin
    r_reset_sampled <= !rrst_n;
    r_edges_since_w_reset <= w_reset_sampled ? r_edges_since_w_reset + 1 : 0;
  end

  // Writer
  initial begin
    automatic int reset_cycles = 0;
    automatic bit was_reset = 1'b1;
    automatic bit was_flushed = 1'b1;
    automatic int pushed_since_flush = 0;
    wrst_n = 1'b0;
    wvalid = 1'b0;
    wdata  = '0;
    forever begin
      @(negedge wclk);
      if (wfull) w_full_cycles++;

      was_reset = !wrst_n;
      if (reset_cycles == 0 && phase == PHASE_TRAFFIC && $urandom_range(1, reset_odds) == 1) begin
        reset_cycles = $urandom_range(1, 6);
        w_resets++;
      end
      if (reset_cycles > 0) reset_cycles--;
      wrst_n = !(reset_cycles > 0) || phase == PHASE_DONE;
      if (phase == PHASE_DONE && was_reset) wrst_n = 1'b1;

      wvalid = (phase == PHASE_TRAFFIC) && ($urandom_range(1, 100) <= write_percent);
      if (was_reset && wrst_n) wvalid = 1'b1;
      wdata = WIDTH'(next_seq);
      #0.01;

      if (!wrst_n && wready) fail("write side ready in its own reset");
      if (was_reset && wrst_n && wready)
        fail("write side ready in the first cycle after its reset");
      if (r_reset_sampled && w_edges_since_r_reset >= PEER_RESET_EDGES) begin
        peer_checks++;
        if (wready) fail("write side ready while the read side is in reset");
      end

      // Full and ready as the write side sees them
      if (wready !== (!wfull && !wflush)) fail("write ready is not (not full and not flushing)");
      if (wflush) begin
        pushed_since_flush = 0;
      end else begin
        if (was_flushed) w_flush_ends++;
        if (wfull && pushed_since_flush < DEPTH)
          fail($sformatf("write side full after %0d words since the flush", pushed_since_flush));
      end
      was_flushed = wflush;

      // The handshake inputs are stable until the edge, so the push is certain
      if (wvalid && wready) begin
        epoch_of[next_seq] = flush_epoch;
        next_seq++;
        pushed_since_flush++;
      end
    end
  end

  // Reader
  initial begin
    automatic bit pop_pending = 1'b0;
    automatic int pop_epoch = 0;
    logic [WIDTH-1:0] pop_data;
    automatic int reset_cycles = 0;
    automatic bit was_reset = 1'b1;
    rrst_n = 1'b0;
    rready = 1'b0;
    forever begin
      @(negedge rclk);
      if (pop_pending) begin
        int seq;
        seq = int'(pop_data);
        reads++;
        if (!epoch_of.exists(seq)) begin
          fail($sformatf("read %0d, which was never written", seq));
        end else if (epoch_of[seq] != pop_epoch) begin
          fail($sformatf("read %0d, which a flush should have removed", seq));
        end else if (seq <= last_read) begin
          fail($sformatf("read %0d after %0d", seq, last_read));
        end else begin
          for (int skipped = last_read + 1; skipped < seq; skipped++) begin
            if (epoch_of[skipped] == pop_epoch) begin
              fail($sformatf("item %0d lost before %0d", skipped, seq));
            end
            flushed++;
          end
          last_read = seq;
        end
      end

      was_reset = !rrst_n;
      if (reset_cycles == 0 && phase == PHASE_TRAFFIC && $urandom_range(
              1, 4 * reset_odds
          ) == 1) begin
        reset_cycles = $urandom_range(1, 12);
        r_resets++;
      end
      if (reset_cycles > 0) reset_cycles--;
      rrst_n = !(reset_cycles > 0);

      rready = (phase != PHASE_TRAFFIC) || ($urandom_range(1, 100) <= read_percent);
      if (was_reset && rrst_n) rready = 1'b1;
      #0.01;

      if (!rrst_n && rvalid) fail("read side valid in its own reset");
      if (was_reset && rrst_n && rvalid) fail("read side valid in the first cycle after its reset");
      if (w_reset_sampled && r_edges_since_w_reset >= PEER_RESET_EDGES) begin
        peer_checks++;
        if (rvalid) fail("read side valid while the write side is in reset");
      end
      if (rvalid && rempty) fail("valid while empty");
      pop_pending = rvalid && rready;
      pop_epoch = flush_epoch;
      pop_data = rdata;
    end
  end

  // Cycle watchdog on the read clock
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge rclk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Scenarios: write clock slower, faster and close to the read clock
  initial begin
    automatic realtime w_halves[3] = '{12.5, 1.5, 3.3};
    automatic realtime r_halves[3] = '{1.5, 5.2, 3.1};
    for (int scenario = 0; scenario < 3; scenario++) begin
      w_half = w_halves[scenario];
      r_half = r_halves[scenario];
      phase  = PHASE_TRAFFIC;
      for (int step = 0; step < 8; step++) begin
        write_percent = $urandom_range(20, 100);
        read_percent = $urandom_range(10, 100);
        reset_odds = $urandom_range(40, 400);
        #(2000 * (w_half + r_half));
      end

      // Drain and check that every live item came out
      phase = PHASE_DRAIN;
      #(200 * (w_half + r_half) + 50 * DEPTH * 2 * r_half);
      for (int seq = last_read + 1; seq < next_seq; seq++) begin
        if (epoch_of[seq] == flush_epoch) fail($sformatf("item %0d never read", seq));
        else flushed++;
      end
      last_read = next_seq - 1;
      if (!rempty) fail("not empty after the drain");
      $display(
          "scenario %0d: write half period %0.1f ns, read %0.1f ns, %0d written, %0d read, %0d flushed",
          scenario, w_half, r_half, next_seq, reads, flushed);
    end

    if (w_resets < 10 || r_resets < 10 || w_full_cycles == 0 || peer_checks == 0 || reads < 1000
        || w_flush_ends < 10) begin
      fail($sformatf(
           "too little exercise: %0d write resets, %0d read resets, %0d full cycles, %0d peer checks, %0d flush ends",
           w_resets,
           r_resets,
           w_full_cycles,
           peer_checks,
           w_flush_ends
           ));
    end
    $display("%0d write resets, %0d read resets, %0d flush epochs, %0d errors", w_resets, r_resets,
             flush_epoch, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "async_fifo");
    end
  end

endmodule
