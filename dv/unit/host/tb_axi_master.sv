// AXI master: priority, write order, B routing by ID, reads, random slave timing
module tb_axi_master;
  import jsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int BURSTS_PER_SOURCE = 300;
  localparam int READS = 100;
  localparam logic [AXI_ADDR_W-1:0] READ_REGION = 40'h80_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic     [NUM_WR_SOURCES-1:0]                 aw_valid;
  axi_req_t [NUM_WR_SOURCES-1:0]                 aw;
  logic     [NUM_WR_SOURCES-1:0]                 aw_ready;
  logic     [NUM_WR_SOURCES-1:0]                 w_valid;
  logic     [NUM_WR_SOURCES-1:0][AXI_DATA_W-1:0] w_data;
  logic     [NUM_WR_SOURCES-1:0]                 w_last;
  logic     [NUM_WR_SOURCES-1:0]                 w_ready;
  logic     [NUM_WR_SOURCES-1:0]                 b_valid;
  logic     [NUM_WR_SOURCES-1:0][           1:0] b_resp;
  logic                                          ar_valid;
  axi_req_t                                      ar;
  logic                                          ar_ready;
  logic                                          r_valid;
  logic     [    AXI_DATA_W-1:0]                 r_data;
  logic                                          r_last;
  logic     [               1:0]                 r_resp;
  logic                                          r_ready;

  logic     [      AXI_ID_W-1:0]                 awid;
  logic     [    AXI_ADDR_W-1:0]                 awaddr;
  logic     [     AXI_LEN_W-1:0]                 awlen;
  logic     [               2:0]                 awsize;
  logic     [               1:0]                 awburst;
  logic                                          awvalid;
  logic                                          awready;
  logic     [    AXI_DATA_W-1:0]                 wdata;
  logic     [  AXI_DATA_W/8-1:0]                 wstrb;
  logic                                          wlast;
  logic                                          wvalid;
  logic                                          wready;
  logic     [      AXI_ID_W-1:0]                 bid;
  logic     [               1:0]                 bresp;
  logic                                          bvalid;
  logic                                          bready;
  logic     [      AXI_ID_W-1:0]                 arid;
  logic     [    AXI_ADDR_W-1:0]                 araddr;
  logic     [     AXI_LEN_W-1:0]                 arlen;
  logic     [               2:0]                 arsize;
  logic     [               1:0]                 arburst;
  logic                                          arvalid;
  logic                                          arready;
  logic     [      AXI_ID_W-1:0]                 rid;
  logic     [    AXI_DATA_W-1:0]                 rdata;
  logic     [               1:0]                 rresp;
  logic                                          rlast;
  logic                                          rvalid;
  logic                                          rready;

  jsh_axi_master dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_aw_valid   (aw_valid),
      .i_aw         (aw),
      .o_aw_ready   (aw_ready),
      .i_w_valid    (w_valid),
      .i_w_data     (w_data),
      .i_w_last     (w_last),
      .o_w_ready    (w_ready),
      .o_b_valid    (b_valid),
      .o_b_resp     (b_resp),
      .i_ar_valid   (ar_valid),
      .i_ar         (ar),
      .o_ar_ready   (ar_ready),
      .o_r_valid    (r_valid),
      .o_r_data     (r_data),
      .o_r_last     (r_last),
      .o_r_resp     (r_resp),
      .i_r_ready    (r_ready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(input logic [AXI_ADDR_W-1:0] addr);
    return {addr[31:0] ^ 32'hA5A5_0F0F, 8'(addr[39:32]) ^ 8'h3C, 24'(addr[31:3]) * 24'd977};
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Write sources: bursts of 1 to 16 beats inside one 4 KB page, data from
  // the address so that the slave can tell which burst a beat belongs to
  axi_req_t source_w_queue[NUM_WR_SOURCES][$];
  logic [1:0] slave_b_sent[NUM_WR_SOURCES][$];
  int source_issued[NUM_WR_SOURCES];
  int source_done[NUM_WR_SOURCES];
  int source_beat[NUM_WR_SOURCES];
  int source_rate[NUM_WR_SOURCES];

  // Every source, the read source and the slave's readies offer a transfer in the first cycle
  // after the reset
  bit offer_at_release = 1'b0;

  function automatic axi_req_t random_burst(input int src, input int number);
    axi_req_t burst;
    int beats;
    beats = $urandom_range(1, 16);
    burst = '0;
    burst.len = AXI_LEN_W'(beats - 1);
    burst.addr = {4'(src + 1), 16'(number), 8'($urandom), 12'($urandom_range(0, 512 - beats) * 8)};
    return burst;
  endfunction

  for (genvar src = 0; src < NUM_WR_SOURCES; src++) begin : g_source
    always @(posedge clk) begin
      if (!rst_n) begin
        aw_valid[src] <= 1'b0;
        aw[src] <= '0;
        w_valid[src] <= 1'b0;
        w_data[src] <= '0;
        w_last[src] <= 1'b0;
        source_issued[src] <= 0;
        source_done[src] <= 0;
        source_beat[src] = 0;
        source_w_queue[src].delete();
        if (offer_at_release) begin
          aw_valid[src] <= 1'b1;
          aw[src] <= random_burst(src, 0);
        end
      end else begin
        // Address
        if (aw_valid[src] && aw_ready[src]) begin
          source_w_queue[src].push_back(aw[src]);
          source_issued[src] <= source_issued[src] + 1;
          aw_valid[src] <= 1'b0;
        end else if (!aw_valid[src] && source_issued[src] < BURSTS_PER_SOURCE && $urandom_range(
                0, 99
            ) < source_rate[src]) begin
          aw_valid[src] <= 1'b1;
          aw[src] <= random_burst(src, source_issued[src]);
        end

        // Data, held until taken
        if (w_valid[src] && w_ready[src]) begin
          if (w_last[src]) begin
            void'(source_w_queue[src].pop_front());
            source_beat[src] = 0;
          end else begin
            source_beat[src]++;
          end
        end
        if (!w_valid[src] || w_ready[src]) begin
          if (source_w_queue[src].size() > 0 && $urandom_range(0, 3) != 0) begin
            axi_req_t head;
            head = source_w_queue[src][0];
            w_valid[src] <= 1'b1;
            w_data[src]  <= pattern(head.addr + AXI_ADDR_W'(source_beat[src] * 8));
            w_last[src]  <= (source_beat[src] == int'(head.len));
          end else begin
            w_valid[src] <= 1'b0;
          end
        end

        // Responses come back in order per ID, compared with what the slave sent
        if (b_valid[src]) begin
          if (slave_b_sent[src].size() == 0) begin
            fail($sformatf("source %0d: response it did not expect", src));
          end else begin
            logic [1:0] sent;
            sent = slave_b_sent[src].pop_front();
            if (b_resp[src] !== sent)
              fail($sformatf("source %0d: response %b, slave sent %b", src, b_resp[src], sent));
          end
          source_done[src] <= source_done[src] + 1;
        end
      end
    end
  end

  // Fixed priority at the address grant
  always @(posedge clk) begin
    if (rst_n) begin
      if (!$onehot0(aw_ready)) fail("more than one source granted");
      for (int src = 0; src < NUM_WR_SOURCES; src++) begin
        if (aw_ready[src] && !aw_valid[src]) fail($sformatf("grant to idle source %0d", src));
        for (int higher = 0; higher < src; higher++) begin
          if (aw_ready[src] && aw_valid[higher]) begin
            fail($sformatf("source %0d granted while source %0d waits", src, higher));
          end
        end
      end
    end
  end

  // Slave: random ready, W may come before its address, responses per ID in
  // order but across IDs in random order, some of them SLVERR
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } slave_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } slave_beat_t;

  slave_burst_t slave_aw_queue[$];
  slave_beat_t slave_w_buffer[$];
  logic [1:0] slave_b_pending[4][$];
  slave_burst_t slave_ar_queue[$];
  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-1:0]];
  int slave_beat = 0;
  int slave_bursts = 0;
  int slave_read_beat = 0;
  int ready_bias = 50;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      slave_aw_queue.delete();
      slave_w_buffer.delete();
      slave_ar_queue.delete();
      foreach (slave_b_pending[id]) slave_b_pending[id].delete();
      foreach (slave_b_sent[src]) slave_b_sent[src].delete();
      slave_beat = 0;
      slave_read_beat = 0;
      slave_bursts = 0;
      if (offer_at_release) begin
        awready <= 1'b1;
        wready <= 1'b1;
        arready <= 1'b1;
      end
    end else begin
      if (awvalid && awready) begin
        slave_burst_t burst;
        burst.id   = awid;
        burst.addr = awaddr;
        burst.len  = awlen;
        slave_aw_queue.push_back(burst);
        if (awsize != 3'd3 || awburst != 2'b01) fail("burst size or type");
        if (int'(awaddr[11:0]) + (int'(awlen) + 1) * 8 > 4096) fail("burst crosses 4 KB");
      end
      if (wvalid && wready) begin
        slave_beat_t beat;
        beat.data = wdata;
        beat.last = wlast;
        slave_w_buffer.push_back(beat);
        if (wstrb != '1) fail("byte strobes not all set");
      end
      awready <= ($urandom_range(0, 99) < ready_bias);
      wready  <= ($urandom_range(0, 99) < ready_bias);

      // Match data to addresses in order
      while (slave_aw_queue.size() > 0 && slave_w_buffer.size() > 0) begin
        slave_burst_t burst;
        slave_beat_t beat;
        logic [AXI_ADDR_W-1:0] addr;
        burst = slave_aw_queue[0];
        beat  = slave_w_buffer.pop_front();
        addr  = burst.addr + AXI_ADDR_W'(slave_beat * 8);
        if (beat.data !== pattern(addr)) begin
          fail($sformatf(
               "beat %0d of burst at %h: data %h, expected %h",
               slave_beat,
               burst.addr,
               beat.data,
               pattern(
                   addr
               )
               ));
        end
        memory[addr] = beat.data;
        if (beat.last != (slave_beat == int'(burst.len)))
          fail($sformatf("wlast wrong at beat %0d", slave_beat));
        if (slave_beat == int'(burst.len)) begin
          slave_b_pending[burst.id].push_back(($urandom_range(0, 9) == 0) ? 2'b10 : 2'b00);
          void'(slave_aw_queue.pop_front());
          slave_beat = 0;
          slave_bursts++;
        end else begin
          slave_beat++;
        end
      end

      // Responses
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && $urandom_range(0, 2) == 0) begin
        int id;
        id = $urandom_range(0, 2);
        if (slave_b_pending[id].size() > 0) begin
          logic [1:0] resp;
          resp = slave_b_pending[id].pop_front();
          slave_b_sent[id].push_back(resp);
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(id);
          bresp <= resp;
        end
      end

      // Reads
      if (arvalid && arready) begin
        slave_burst_t burst;
        burst.id   = arid;
        burst.addr = araddr;
        burst.len  = arlen;
        slave_ar_queue.push_back(burst);
        if (arid != AXI_ID_READBACK) fail("read ID");
        if (int'(araddr[11:0]) + (int'(arlen) + 1) * 8 > 4096) fail("read crosses 4 KB");
      end
      arready <= ($urandom_range(0, 99) < ready_bias);
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if ((!rvalid || rready) && slave_ar_queue.size() > 0 && $urandom_range(0, 1)) begin
        slave_burst_t burst;
        burst = slave_ar_queue[0];
        rvalid <= 1'b1;
        rid <= burst.id;
        rdata <= pattern(burst.addr + AXI_ADDR_W'(slave_read_beat * 8));
        rresp <= 2'b00;
        rlast <= (slave_read_beat == int'(burst.len));
        if (slave_read_beat == int'(burst.len)) begin
          void'(slave_ar_queue.pop_front());
          slave_read_beat = 0;
        end else begin
          slave_read_beat++;
        end
      end
    end
  end

  // Read source
  axi_req_t read_queue[$];
  int reads_issued = 0;
  int reads_done = 0;
  int read_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar <= '0;
      r_ready <= 1'b0;
      read_queue.delete();
      read_beat = 0;
      reads_issued <= 0;
      reads_done <= 0;
      if (offer_at_release) begin
        ar_valid <= 1'b1;
        ar.len <= AXI_LEN_W'(3);
        ar.addr <= READ_REGION + 40'h100;
      end
    end else begin
      if (ar_valid && ar_ready) begin
        read_queue.push_back(ar);
        reads_issued <= reads_issued + 1;
        ar_valid <= 1'b0;
      end else if (!ar_valid && reads_issued < READS && $urandom_range(0, 9) == 0) begin
        int beats;
        beats = $urandom_range(1, 16);
        ar_valid <= 1'b1;
        ar.len   <= AXI_LEN_W'(beats - 1);
        ar.addr  <= READ_REGION + {16'(reads_issued), 12'($urandom_range(0, 512 - beats) * 8)};
      end
      if (r_valid && r_ready) begin
        if (read_queue.size() == 0) begin
          fail("read data without a request");
        end else begin
          axi_req_t head;
          head = read_queue[0];
          if (r_data !== pattern(head.addr + AXI_ADDR_W'(read_beat * 8))) fail("read data");
          if (r_last != (read_beat == int'(head.len))) fail("rlast");
          if (r_last) begin
            void'(read_queue.pop_front());
            read_beat = 0;
            reads_done <= reads_done + 1;
          end else begin
            read_beat++;
          end
        end
      end
      r_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Reset behaviour at the ports
  always @(posedge clk) begin
    if ($past(!rst_n) && (aw_ready != '0 || w_ready != '0 || ar_ready || bready || rready)) begin
      fail("ready in reset or in the cycle after it");
    end
    if ($past(!rst_n) && (awvalid || wvalid || arvalid)) begin
      fail("valid in reset or in the cycle after it");
    end
  end

  string test_name;

  // Resets low at exactly one clock edge, each in heavy traffic at its own slave load, so that
  // they meet bursts granted and queued, half written, responses owed and reads in flight. The
  // sources, the read source and the slave are reset with the master, as at the top level.
  task automatic reset_rounds();
    int loads[6] = '{50, 10, 90, 30, 5, 70};
    for (int src = 0; src < NUM_WR_SOURCES; src++) source_rate[src] = 100;
    foreach (loads[round]) begin
      ready_bias = loads[round];
      wait (source_issued[round % NUM_WR_SOURCES] >= 10 + 7 * round);
      repeat ($urandom_range(0, 12)) @(negedge clk);
      offer_at_release = 1'b1;
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      offer_at_release = 1'b0;
    end
    for (int src = 0; src < NUM_WR_SOURCES; src++) source_rate[src] = 30;
    ready_bias = 50;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    for (int src = 0; src < NUM_WR_SOURCES; src++) begin
      source_rate[src] = 30;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (test_name == "reset_one") reset_rounds();

    // Phase 1 at moderate load, then a stalled slave with every source busy
    wait (source_issued[0] >= BURSTS_PER_SOURCE / 2);
    ready_bias = 10;
    for (int src = 0; src < NUM_WR_SOURCES; src++) begin
      source_rate[src] = 100;
    end
    wait (source_issued[0] >= BURSTS_PER_SOURCE * 3 / 4);
    ready_bias = 90;

    wait (source_done[0] == BURSTS_PER_SOURCE && source_done[1] == BURSTS_PER_SOURCE
          && source_done[2] == BURSTS_PER_SOURCE && reads_done == READS);
    repeat (20) @(negedge clk);

    if (slave_bursts != NUM_WR_SOURCES * BURSTS_PER_SOURCE) begin
      fail($sformatf("slave saw %0d bursts", slave_bursts));
    end
    for (int src = 0; src < NUM_WR_SOURCES; src++) begin
      if (slave_b_sent[src].size() != 0) fail($sformatf("source %0d missed responses", src));
    end
    if (errors == 0) begin
      $display("PASS: %0d write bursts and %0d reads", NUM_WR_SOURCES * BURSTS_PER_SOURCE, READS);
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "axi_master");
    end
  end

endmodule
