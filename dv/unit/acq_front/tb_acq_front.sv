// Acquisition front testbench: capture, aborts, refusals, search and block reads
module tb_acq_front;
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SAMPLES_MAX = 800000;
  localparam logic [AXI_ADDR_W-1:0] SNAP_ADDR = 40'h01_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] SNAP_ADDR_B = 40'h02_0000_0080;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int BB_LATENCY = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Test selection and stimulus
  string test_name;
  string stim_file;
  string out_file;
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog, no progress for %0d cycles in %s", WATCHDOG_CYCLES, test_name);
      $fatal(1);
    end
  end

  task automatic progress();
    last_progress = cycle;
  endtask

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("FAIL: %s (cycle %0d)", message, cycle);
    end
  endtask

  // DUT ports
  jsh_reg_if reg_bus (.clk(clk));
  logic [NUM_BANDS-1:0] tap_valid;
  sample_t [NUM_BANDS-1:0] tap_sample;
  logic [NUM_BANDS-1:0] tap_flag;
  sidx_t [NUM_BANDS-1:0] tap_index;
  sidx_t [NUM_BANDS-1:0] sample_index;
  logic [NUM_BANDS-1:0][GEN_W-1:0] timebase_gen;
  slot_cfg_t [NUM_BANDS-1:0] slot_cfg;
  logic [NUM_WR_SOURCES-1:0] src_aw_valid;
  axi_req_t [NUM_WR_SOURCES-1:0] src_aw;
  logic [NUM_WR_SOURCES-1:0] src_aw_ready;
  logic [NUM_WR_SOURCES-1:0] src_w_valid;
  logic [NUM_WR_SOURCES-1:0][AXI_DATA_W-1:0] src_w_data;
  logic [NUM_WR_SOURCES-1:0] src_w_last;
  logic [NUM_WR_SOURCES-1:0] src_w_ready;
  logic [NUM_WR_SOURCES-1:0] src_b_valid;
  logic [NUM_WR_SOURCES-1:0][1:0] src_b_resp;
  logic rd_ar_valid;
  axi_req_t rd_ar;
  logic rd_ar_ready;
  logic rd_r_valid;
  logic [AXI_DATA_W-1:0] rd_r_data;
  logic rd_r_last;
  logic [1:0] rd_r_resp;
  logic rd_r_ready;
  logic corr_start;
  acq_search_cfg_t corr_cfg;
  logic corr_done;
  logic corr_error;
  logic slot_valid;
  acq_slot_t slot;
  logic slot_ready;
  logic slot_release;
  logic bb_req_valid;
  acq_bb_req_t bb_req;
  logic bb_req_ready;
  logic bb_valid;
  bb_sample_t bb_sample;
  logic bb_last;
  logic irq_done;
  logic irq_error;

  jsh_acq_front u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg_req     (reg_bus.req),
      .o_reg_rsp     (reg_bus.rsp),
      .i_tap_valid   (tap_valid),
      .i_tap_sample  (tap_sample),
      .i_tap_flag    (tap_flag),
      .i_tap_index   (tap_index),
      .i_sample_index(sample_index),
      .i_timebase_gen(timebase_gen),
      .i_slot_cfg    (slot_cfg),
      .o_aw_valid    (src_aw_valid[WR_SRC_CAPTURE]),
      .o_aw          (src_aw[WR_SRC_CAPTURE]),
      .i_aw_ready    (src_aw_ready[WR_SRC_CAPTURE]),
      .o_w_valid     (src_w_valid[WR_SRC_CAPTURE]),
      .o_w_data      (src_w_data[WR_SRC_CAPTURE]),
      .o_w_last      (src_w_last[WR_SRC_CAPTURE]),
      .i_w_ready     (src_w_ready[WR_SRC_CAPTURE]),
      .i_b_valid     (src_b_valid[WR_SRC_CAPTURE]),
      .i_b_resp      (src_b_resp[WR_SRC_CAPTURE]),
      .o_ar_valid    (rd_ar_valid),
      .o_ar          (rd_ar),
      .i_ar_ready    (rd_ar_ready),
      .i_r_valid     (rd_r_valid),
      .i_r_data      (rd_r_data),
      .i_r_last      (rd_r_last),
      .i_r_resp      (rd_r_resp),
      .o_r_ready     (rd_r_ready),
      .o_corr_start  (corr_start),
      .o_corr_cfg    (corr_cfg),
      .i_corr_done   (corr_done),
      .i_corr_error  (corr_error),
      .o_slot_valid  (slot_valid),
      .o_slot        (slot),
      .i_slot_ready  (slot_ready),
      .i_slot_release(slot_release),
      .i_bb_req_valid(bb_req_valid),
      .i_bb_req      (bb_req),
      .o_bb_req_ready(bb_req_ready),
      .o_bb_valid    (bb_valid),
      .o_bb_sample   (bb_sample),
      .o_bb_last     (bb_last),
      .o_irq_done    (irq_done),
      .o_irq_error   (irq_error)
  );

  // AXI master and system memory
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  assign src_aw_valid[WR_SRC_RECORD] = 1'b0;
  assign src_aw[WR_SRC_RECORD] = '0;
  assign src_w_valid[WR_SRC_RECORD] = 1'b0;
  assign src_w_data[WR_SRC_RECORD] = '0;
  assign src_w_last[WR_SRC_RECORD] = 1'b0;
`ifdef WITH_CORR
  // The correlator itself on the other side of the slot and block ports
  logic corr_busy;

  jsh_fft_corr u_corr (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (corr_start),
      .i_cfg         (corr_cfg),
      .o_busy        (corr_busy),
      .o_done        (corr_done),
      .o_error       (corr_error),
      .i_slot_valid  (slot_valid),
      .i_slot        (slot),
      .o_slot_ready  (slot_ready),
      .o_slot_release(slot_release),
      .o_bb_req_valid(bb_req_valid),
      .o_bb_req      (bb_req),
      .i_bb_req_ready(bb_req_ready),
      .i_bb_valid    (bb_valid),
      .i_bb_sample   (bb_sample),
      .i_bb_last     (bb_last),
      .o_aw_valid    (src_aw_valid[WR_SRC_RESULT]),
      .o_aw          (src_aw[WR_SRC_RESULT]),
      .i_aw_ready    (src_aw_ready[WR_SRC_RESULT]),
      .o_w_valid     (src_w_valid[WR_SRC_RESULT]),
      .o_w_data      (src_w_data[WR_SRC_RESULT]),
      .o_w_last      (src_w_last[WR_SRC_RESULT]),
      .i_w_ready     (src_w_ready[WR_SRC_RESULT]),
      .i_b_valid     (src_b_valid[WR_SRC_RESULT]),
      .i_b_resp      (src_b_resp[WR_SRC_RESULT])
  );
`else
  assign src_aw_valid[WR_SRC_RESULT] = 1'b0;
  assign src_aw[WR_SRC_RESULT] = '0;
  assign src_w_valid[WR_SRC_RESULT] = 1'b0;
  assign src_w_data[WR_SRC_RESULT] = '0;
  assign src_w_last[WR_SRC_RESULT] = 1'b0;
`endif

  jsh_axi_master u_master (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_aw_valid   (src_aw_valid),
      .i_aw         (src_aw),
      .o_aw_ready   (src_aw_ready),
      .i_w_valid    (src_w_valid),
      .i_w_data     (src_w_data),
      .i_w_last     (src_w_last),
      .o_w_ready    (src_w_ready),
      .o_b_valid    (src_b_valid),
      .o_b_resp     (src_b_resp),
      .i_ar_valid   (rd_ar_valid),
      .i_ar         (rd_ar),
      .o_ar_ready   (rd_ar_ready),
      .o_r_valid    (rd_r_valid),
      .o_r_data     (rd_r_data),
      .o_r_last     (rd_r_last),
      .o_r_resp     (rd_r_resp),
      .i_r_ready    (rd_r_ready),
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

  // Memory: random ready, response delay and read latency
  logic [63:0] mem[logic [AXI_ADDR_W-4:0]];
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit aw_stall = 1'b0;
  int read_latency_min = 40;
  int read_latency_max = 120;
  logic [AXI_ADDR_W-1:0] write_error_addr = '1;
  logic [AXI_ADDR_W-1:0] read_error_addr = '1;
  int bursts_written = 0;
  int result_bursts = 0;
  int max_burst_beats = 0;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    longint unsigned due;
    logic [1:0] resp;
  } burst_t;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  logic [63:0] w_data_queue[$];
  logic w_last_queue[$];
  int w_beat = 0;
  int r_beat = 0;


  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      r_queue.delete();
      w_data_queue.delete();
      w_last_queue.delete();
      w_beat = 0;
      r_beat = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.resp = RESP_OKAY;
        check(awburst == 2'b01 && awsize == 3'd3, "write burst is INCR of 8 bytes");
        check(burst.beats <= 16, "write burst of at most 16 beats");
        if (burst.beats > max_burst_beats) max_burst_beats = burst.beats;
        aw_queue.push_back(burst);
      end
      // Write data may arrive ahead of its address
      if (wvalid && wready) begin
        w_data_queue.push_back(wdata);
        w_last_queue.push_back(wlast);
      end
      while (aw_queue.size() > 0 && w_data_queue.size() > 0) begin
        logic [AXI_ADDR_W-1:0] addr;
        logic last;
        addr = aw_queue[0].addr + AXI_ADDR_W'(8 * w_beat);
        mem[addr[AXI_ADDR_W-1:3]] = w_data_queue.pop_front();
        last = w_last_queue.pop_front();
        if (addr == write_error_addr) aw_queue[0].resp = RESP_SLVERR;
        w_beat++;
        check(last == (w_beat == aw_queue[0].beats), "WLAST on the last beat");
        if (w_beat == aw_queue[0].beats) begin
          burst_t done;
          done = aw_queue.pop_front();
          done.due = cycle + longint'($urandom_range(1, 30));
          b_queue.push_back(done);
          bursts_written++;
          if (done.id == AXI_ID_ACQ_RESULT) result_bursts++;
          w_beat = 0;
        end
      end
      if (bvalid && bready) begin
        void'(b_queue.pop_front());
      end
      if (arvalid && arready) begin
        burst_t burst;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.due = cycle + longint'($urandom_range(read_latency_min, read_latency_max));
        burst.resp = (araddr == read_error_addr) ? RESP_SLVERR : RESP_OKAY;
        check(arid == AXI_ID_READBACK, "reads carry ID 3");
        check(burst.beats <= 16, "read burst of at most 16 beats");
        if (r_queue.size() > 0 && r_queue[$].due > burst.due) burst.due = r_queue[$].due;
        r_queue.push_back(burst);
      end
      if (rvalid && rready) begin
        r_beat++;
        if (r_beat == r_queue[0].beats) begin
          void'(r_queue.pop_front());
          r_beat = 0;
        end
      end
    end
  end

  // Outputs change on the falling edge, from the queues of the rising edge
  always @(negedge clk) begin
    awready <= rst_n && !aw_stall && ($urandom_range(0, 99) < aw_ready_pct);
    wready <= rst_n && ($urandom_range(0, 99) < w_ready_pct);
    arready <= rst_n && ($urandom_range(0, 99) < 80);
    bvalid <= rst_n && (b_queue.size() > 0) && (b_queue.size() > 0 && b_queue[0].due <= cycle);
    bid <= (b_queue.size() > 0) ? b_queue[0].id : '0;
    bresp <= (b_queue.size() > 0) ? b_queue[0].resp : '0;
    rvalid <= rst_n && (r_queue.size() > 0) && (r_queue.size() > 0 && r_queue[0].due <= cycle);
    rid <= (r_queue.size() > 0) ? r_queue[0].id : '0;
    rresp <= (r_queue.size() > 0) ? r_queue[0].resp : '0;
    rlast <= (r_queue.size() > 0) && (r_beat == r_queue[0].beats - 1);
    if (r_queue.size() > 0 && mem.exists(r_queue[0].addr[AXI_ADDR_W-1:3] + (AXI_ADDR_W - 3)'(r_beat))) begin
      rdata <= mem[r_queue[0].addr[AXI_ADDR_W-1:3]+(AXI_ADDR_W-3)'(r_beat)];
    end else begin
      rdata <= '0;
    end
  end

  // Register bus
  jsh_reg_driver bus = new(reg_bus, WIN_ACQ);

  task automatic reg_access(input bit write, input logic [REG_ADDR_W-1:0] offset, input logic [31:0] data,
                            output reg_rsp_t rsp);
    bus.access(write, offset, data, rsp);
    progress();
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] data);
    reg_rsp_t rsp;
    reg_access(1'b1, offset, data, rsp);
    check(!rsp.error && !rsp.refused, $sformatf("write of 0x%0h answered OKAY", offset));
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] offset, output logic [31:0] data);
    reg_rsp_t rsp;
    reg_access(1'b0, offset, '0, rsp);
    check(!rsp.error, $sformatf("read of 0x%0h answered OKAY", offset));
    data = rsp.rdata;
  endtask

  task automatic command(input int op, input cmd_result_e expected);
    reg_rsp_t rsp;
    reg_access(1'b1, REG_ACQ_CMD, 32'(op), rsp);
    // A capture takes effect on the next edge and a search one edge later
    repeat (2) @(posedge clk);
    #1;
    if (expected == CMD_OK) begin
      check(!rsp.refused && !rsp.error, $sformatf("op %0d accepted", op));
    end else begin
      check(rsp.refused && !rsp.error && (rsp.rdata[3:0] == expected),
            $sformatf("op %0d refused with %0d, got refused %0b code %0d", op, expected, rsp.refused,
                      rsp.rdata[3:0]));
    end
  endtask

  function automatic logic [31:0] status();
    return 32'({u_dut.srch_draining, u_dut.srch_cause_r, 2'b00, u_dut.srch_state_r, 1'b0, u_dut.cap_cause,
                u_dut.cap_waiting, u_dut.cap_draining, u_dut.cap_state});
  endfunction

  // Interrupt counts
  int done_irqs = 0;
  int error_irqs = 0;

  always @(posedge clk) begin
    if (rst_n && irq_done) done_irqs++;
    if (rst_n && irq_error) error_irqs++;
  end

  // Tap of band 0: samples from the stimulus, one every tap_gap cycles
  sample_t stimulus[SAMPLES_MAX];
  bit stimulus_flag[SAMPLES_MAX];
  int stimulus_count = 0;
  int tap_gap = 2;
  sidx_t next_index = 0;
  bit tap_enable = 1'b0;
  sidx_t drop_at = '1;
  int drop_count = 0;
  int gap_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid <= '0;
      next_index = 0;
      gap_count = 0;
    end else begin
      tap_valid <= '0;
      gap_count++;
      if (tap_enable && gap_count >= tap_gap) begin
        gap_count = 0;
        if (next_index == drop_at) begin
          next_index += sidx_t'(drop_count);
        end
        // Every band taps the same indices, band 1 with its codes inverted
        for (int band = 0; band < NUM_BANDS; band++) begin
          tap_valid[band] <= 1'b1;
          tap_index[band] <= next_index;
          tap_sample[band] <= stimulus[int'(next_index % sidx_t'(SAMPLES_MAX))] ^ {SAMPLE_W{band[0]}};
          tap_flag[band] <= stimulus_flag[int'(next_index % sidx_t'(SAMPLES_MAX))];
        end
        next_index++;
      end
    end
  end

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      sample_index[band] = next_index;
    end
  end

  // Capture helpers
  task automatic setup_capture(input int ms, input int khz, input sidx_t start, input logic [AXI_ADDR_W-1:0] addr,
                               input bit band = 1'b0);
    reg_write(REG_ACQ_CAP_CFG, (32'(ms) << 8) | 32'(band));
    reg_write(REG_ACQ_CAP_KHZ, 32'(khz));
    reg_write(REG_ACQ_CAP_START_LO, start[31:0]);
    reg_write(REG_ACQ_CAP_START_HI, 32'(start[47:32]));
    reg_write(REG_ACQ_CAP_ADDR_LO, addr[31:0]);
    reg_write(REG_ACQ_CAP_ADDR_HI, 32'(addr[39:32]));
  endtask

  task automatic wait_capture_end(input int limit);
    int waited = 0;
    while ((u_dut.cap_state == CAP_RUNNING || u_dut.cap_draining) && waited < limit) begin
      @(posedge clk);
      waited++;
      if (waited % 1000 == 0) progress();
    end
    check(waited < limit, "capture ended in time");
    // Let the interrupt pulse of the last edge be counted
    repeat (2) @(posedge clk);
  endtask

  // Groups of 64 samples: eight sample beats, then the flag beat
  function automatic bit snapshot_matches(input sidx_t start, input int length, input logic [AXI_ADDR_W-1:0] addr,
                                          input bit band = 1'b0);
    int groups = (length + 63) / 64;
    for (int beat = 0; beat < 9 * groups; beat++) begin
      logic [AXI_ADDR_W-1:0] beat_addr;
      logic [63:0] word;
      logic [63:0] expected;
      int group = beat / 9;
      int k = beat % 9;
      beat_addr = addr + AXI_ADDR_W'(8 * beat);
      word = mem.exists(beat_addr[AXI_ADDR_W-1:3]) ? mem[beat_addr[AXI_ADDR_W-1:3]] : 'x;
      expected = '0;
      for (int j = 0; j < 64; j++) begin
        int m = 64 * group + (k < 8 ? 8 * k + j : j);
        if (m >= length || (k < 8 && j >= 8)) continue;
        if (k < 8) begin
          expected[8*j+:8] = stimulus[int'((start + sidx_t'(m)) % sidx_t'(SAMPLES_MAX))] ^ {8{band}};
        end else begin
          expected[j] = stimulus_flag[int'((start + sidx_t'(m)) % sidx_t'(SAMPLES_MAX))];
        end
      end
      if (word !== expected) begin
        $display("snapshot beat %0d: got %016h, expected %016h", beat, word, expected);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic fill_random_stimulus();
    for (int i = 0; i < SAMPLES_MAX; i++) begin
      stimulus[i] = sample_t'($urandom());
      stimulus_flag[i] = ($urandom_range(15) == 0);
    end
    stimulus_count = SAMPLES_MAX;
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "acq_front_tests.svh"

  initial begin
    bus.sample_on_falling = 1;
    tap_valid = '0;
    tap_sample = '0;
    tap_flag = '0;
    tap_index = '0;
    timebase_gen = '0;
    slot_cfg = '0;
`ifndef WITH_CORR
    corr_done = 1'b0;
    corr_error = 1'b0;
    slot_ready = 1'b0;
    slot_release = 1'b0;
    bb_req_valid = 1'b0;
    bb_req = '0;
`endif
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "capture";
    if (!$value$plusargs("STIM=%s", stim_file)) stim_file = "";
    if (!$value$plusargs("OUT=%s", out_file)) out_file = "";
    void'($value$plusargs("READ_LATENCY_MIN=%d", read_latency_min));
    void'($value$plusargs("READ_LATENCY_MAX=%d", read_latency_max));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_test(test_name);
    repeat (20) @(negedge clk);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
