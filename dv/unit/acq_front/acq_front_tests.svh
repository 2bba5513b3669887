// Test bodies of the acquisition front testbench

// Capture layout: whole and partial last groups and beats, random write
// backpressure
task automatic test_capture();
  logic [31:0] value;
  sidx_t start;
  int lengths[3] = '{8000, 8003, 8056};
  fill_random_stimulus();
  tap_enable = 1'b1;
  for (int run = 0; run < 3; run++) begin
    int length = lengths[run];
    logic [AXI_ADDR_W-1:0] addr = run == 1 ? SNAP_ADDR_B : SNAP_ADDR;
    aw_ready_pct = run == 0 ? 100 : 40;
    w_ready_pct = run == 0 ? 100 : 50;
    start = next_index + 300;
    setup_capture(1, length, start, addr);
    command(1, CMD_OK);
    reg_read(REG_ACQ_STATUS, value);
    check(value[1:0] == 2'd1 && value[3], "capture waits for its start sample");
    wait_capture_end(400000);
    reg_read(REG_ACQ_STATUS, value);
    check(value[1:0] == 2'd2 && value[6:4] == 3'd0, $sformatf("capture complete, status %08h", value));
    reg_read(REG_ACQ_CAP_COUNT, value);
    check(value == 32'(length), "sample count");
    check(snapshot_matches(start, length, addr), "snapshot layout in memory");
  end
  // The other band of the large build, whose codes the testbench inverts
  if (NUM_BANDS > 1) begin
    aw_ready_pct = 100;
    w_ready_pct = 100;
    start = next_index + 300;
    setup_capture(1, 8000, start, SNAP_ADDR, 1'b1);
    command(1, CMD_OK);
    wait_capture_end(400000);
    check(u_dut.cap_state == CAP_COMPLETE, "capture of band 1 complete");
    check(snapshot_matches(start, 8000, SNAP_ADDR, 1'b1), "snapshot of band 1");
  end
  check(done_irqs == 2 + NUM_BANDS && error_irqs == 0,
        $sformatf("one done interrupt per capture, %0d done and %0d error", done_irqs, error_irqs));
  check(max_burst_beats == 16, "full bursts of 16 beats");
endtask

// Every abort cause, each followed by a capture that completes
task automatic abort_and_recover(input int cause);
  logic [31:0] value;
  sidx_t start;
  int errors_before = error_irqs;
  start = next_index + 200;
  setup_capture(1, 8000, start, SNAP_ADDR);
  unique case (cause)
    1: aw_stall = 1'b1;
    2: begin
      drop_at = start + 3000;
      drop_count = 5;
    end
    4: write_error_addr = SNAP_ADDR + 40'd2048;
    default: ;
  endcase
  command(1, CMD_OK);
  if (cause == 3) begin
    repeat (4000) @(posedge clk);
    timebase_gen[0] = timebase_gen[0] + 1'b1;
  end
  if (cause == 5) begin
    repeat (3000) @(posedge clk);
    command(3, CMD_OK);
  end
  if (cause == 1) begin
    while (u_dut.cap_state == CAP_RUNNING) @(posedge clk);
    repeat (100) @(posedge clk);
    check(u_dut.cap_draining, "a stalled abort drains");
    aw_stall = 1'b0;
  end
  wait_capture_end(400000);
  reg_read(REG_ACQ_STATUS, value);
  check(value[1:0] == 2'd3 && value[6:4] == 3'(cause) && !value[2],
        $sformatf("abort cause %0d, status %08h", cause, value));
  check(error_irqs == errors_before + 1, "one error interrupt per abort");
  command(2, CMD_BAD_ARG);
  drop_at = '1;
  write_error_addr = '1;
  start = next_index + 200;
  setup_capture(1, 8000, start, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(400000);
  check(u_dut.cap_state == CAP_COMPLETE, $sformatf("capture after abort cause %0d completes", cause));
  check(snapshot_matches(start, 8000, SNAP_ADDR), "snapshot after an abort");
endtask

task automatic test_aborts();
  fill_random_stimulus();
  tap_enable = 1'b1;
  tap_gap = 1;
  for (int cause = 1; cause <= 5; cause++) begin
    abort_and_recover(cause);
  end
  // A generation step while waiting aborts too
  begin
    logic [31:0] value;
    setup_capture(1, 8000, next_index + 20000, SNAP_ADDR);
    command(1, CMD_OK);
    repeat (100) @(posedge clk);
    timebase_gen[0] = timebase_gen[0] + 1'b1;
    repeat (10) @(posedge clk);
    reg_read(REG_ACQ_STATUS, value);
    check(value[1:0] == 2'd3 && value[6:4] == 3'd3, "generation step while waiting aborts with cause 3");
  end
endtask

// Refusals of both commands and of the abort
task automatic test_refusals();
  logic [31:0] value;
  fill_random_stimulus();
  tap_enable = 1'b1;
  command(2, CMD_BAD_ARG);
  command(3, CMD_NOT_ACTIVE);
  setup_capture(0, 8000, next_index + 1000, SNAP_ADDR);
  command(1, CMD_BAD_ARG);
  setup_capture(21, 8000, next_index + 1000, SNAP_ADDR);
  command(1, CMD_BAD_ARG);
  setup_capture(1, 7999, next_index + 1000, SNAP_ADDR);
  command(1, CMD_BAD_ARG);
  setup_capture(1, 40001, next_index + 1000, SNAP_ADDR);
  command(1, CMD_BAD_ARG);
  if (NUM_BANDS == 1) begin
    setup_capture(1, 8000, next_index + 1000, SNAP_ADDR);
    reg_write(REG_ACQ_CAP_CFG, 32'h0000_0101);
    command(1, CMD_BAD_ARG);
  end
  setup_capture(1, 8000, next_index - 1, SNAP_ADDR);
  command(1, CMD_START_LATE);
  setup_capture(1, 8000, next_index + 2000, SNAP_ADDR);
  command(1, CMD_OK);
  command(1, CMD_BUSY);
  command(2, CMD_BAD_ARG);
  wait_capture_end(400000);
  check(u_dut.cap_state == CAP_COMPLETE, "capture complete");
  command(3, CMD_NOT_ACTIVE);
  reg_write(REG_ACQ_SLOT_MASK, 0);
  command(2, CMD_BAD_ARG);
  reg_write(REG_ACQ_SLOT_MASK, 32'h1);
  reg_write(REG_ACQ_DOPPLER, 32'h0000_0900);
  command(2, CMD_BAD_ARG);
  reg_write(REG_ACQ_DOPPLER, 32'h0000_5100);
  command(2, CMD_BAD_ARG);
  reg_write(REG_ACQ_DOPPLER, 32'h0000_0A00);
  reg_write(REG_ACQ_NC, 0);
  command(2, CMD_BAD_ARG);
  reg_write(REG_ACQ_NC, 2);
  command(2, CMD_BAD_ARG);
  reg_write(REG_ACQ_NC, 1);
  reg_write(REG_ACQ_RATE, 32'h00FF_FFFF);
  command(2, CMD_BAD_ARG);
  reg_write(REG_ACQ_RATE, 32'h4000_0001);
  command(2, CMD_BAD_ARG);
  // The snapshot is 8,000 kHz, so R x 8,000 must lie within 2^29 of 2^42
  reg_write(REG_ACQ_RATE, 32'h2000_0000);
  command(2, CMD_RATE_MISMATCH);
  reg_write(REG_ACQ_RATE, 32'h20C3_9581);
  command(2, CMD_RATE_MISMATCH);
  reg_write(REG_ACQ_RATE, 32'h20C5_A1CB);
  command(2, CMD_RATE_MISMATCH);
  reg_write(REG_ACQ_RATE, 32'h20C5_A1CA);
  command(2, CMD_OK);
  command(2, CMD_BUSY);
  setup_capture(1, 8000, next_index + 2000, SNAP_ADDR);
  command(1, CMD_BUSY);
  // Register holes, read-only writes and reset values
  begin
    reg_rsp_t rsp;
    reg_access(1'b0, 16'h0044, '0, rsp);
    check(rsp.error, "hole answers an error");
    reg_access(1'b1, 16'h03FC, '0, rsp);
    check(rsp.error, "write to a hole answers an error");
    reg_access(1'b1, REG_ACQ_STATUS, '1, rsp);
    check(!rsp.error && !rsp.refused, "write to a read-only register is ignored");
    reg_read(REG_ACQ_CAP_ADDR_LO, value);
    check(value[6:0] == '0, "snapshot address bits 6:0 read 0");
    reg_read(REG_ACQ_SHIFT, value);
    check(value == 32'd14, "shift reset value");
    reg_write(REG_ACQ_RESULT_LO, '1);
    reg_read(REG_ACQ_RESULT_LO, value);
    check(value == 32'hFFFF_FFC0, "result address bits 5:0 read 0");
    reg_write(REG_ACQ_CAP_ADDR_LO, '1);
    reg_read(REG_ACQ_CAP_ADDR_LO, value);
    check(value == 32'hFFFF_FF80, "snapshot address bits 6:0 read 0");
  end
endtask

`ifndef WITH_CORR
// Correlator model: takes every slot, reads every block plain and rotated
int slot_cycles[$];

task automatic correlator(input logic [NUM_SLOTS-1:0] mask, input int ms, input int out_handle);
  int taken = 0;
  int expected_half = 0;
  int highest = 0;
  for (int s = 0; s < NUM_SLOTS; s++) if (mask[s]) highest = s;
  wait (corr_start);
  check(corr_cfg.slot_mask == mask && corr_cfg.nc_blocks == ACQ_MS_W'(1), "search configuration handed over");
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (!mask[s]) continue;
    begin
      acq_slot_t got;
      int requests;
      longint unsigned first_cycle;
      longint unsigned accept_cycle;
      longint unsigned offer_cycle;
      int received = 0;
      int last_seen = 0;
      bit gap = 1'b0;
      @(negedge clk);
      while (!slot_valid) begin
        @(negedge clk);
        progress();
      end
      offer_cycle = cycle;
      repeat ($urandom_range(0, 5)) @(negedge clk);
      got = slot;
      slot_ready = 1'b1;
      @(negedge clk);
      slot_ready = 1'b0;
      slot_cycles.push_back(int'(offer_cycle));
      check(got.slot == SLOT_IDX_W'(s), $sformatf("slot %0d offered in mask order, got %0d", s, got.slot));
      check(got.half == ((ms <= ACQ_HALF_MS) ? 1'(expected_half) : 1'b0), "halves alternate");
      check(got.num_blocks == ACQ_MS_W'(ms), "number of blocks");
      check(got.last == (s == highest), "last flag on the highest slot");
      $fdisplay(out_handle, "clipped %0d %0d", s, got.clipped);
      expected_half ^= 1;
      requests = 2 * ms;
      fork
        begin
          // Ready is sampled before the edge that takes the request
          for (int r = 0; r < requests; r++) begin
            bb_req_valid = 1'b1;
            bb_req = '{half: got.half, block: ACQ_MS_W'(r / 2), rotate: r[0]};
            while (!bb_req_ready) @(negedge clk);
            if (r == 0) accept_cycle = cycle;
            @(negedge clk);
          end
          bb_req_valid = 1'b0;
        end
        begin
          while (received < requests * FFT_N) begin
            @(posedge clk);
            #1;
            if (bb_valid) begin
              if (received == 0) first_cycle = cycle;
              else if (last_seen != int'(cycle) - 1) gap = 1'b1;
              last_seen = int'(cycle);
              check(bb_last == ((received % FFT_N) == FFT_N - 1), "last on the 1,024th sample");
              $fdisplay(out_handle, "%0d %0d %0d %0d %0d", s, (received / FFT_N) % 2, received / (2 * FFT_N),
                        bb_sample.i, bb_sample.q);
              received++;
            end
            progress();
          end
        end
      join
      check(first_cycle - accept_cycle == BB_LATENCY,
            $sformatf("first sample %0d cycles after the request", first_cycle - accept_cycle));
      check(!gap, "queued blocks stream without gaps");
      repeat ($urandom_range(0, 20)) @(negedge clk);
      slot_release = 1'b1;
      @(negedge clk);
      slot_release = 1'b0;
      taken++;
    end
  end
  repeat (10) @(negedge clk);
  corr_done = 1'b1;
  @(negedge clk);
  corr_done = 1'b0;
endtask

// Search of a tone snapshot read from a stimulus file, outputs written for the checker
task automatic test_search();
  int khz;
  int ms;
  int mask;
  int rate;
  int shift;
  int base;
  int spacing;
  logic [SLOT_NUM_W-1:0] first;
  int handle;
  int out_handle;
  int count = 0;
  int value;
  sidx_t start;
  logic [31:0] status_word;
  void'($value$plusargs("KHZ=%d", khz));
  void'($value$plusargs("MS=%d", ms));
  void'($value$plusargs("MASK=%h", mask));
  void'($value$plusargs("RATE=%h", rate));
  void'($value$plusargs("SHIFT=%d", shift));
  void'($value$plusargs("BASE=%h", base));
  void'($value$plusargs("SPACING=%h", spacing));
  if (!$value$plusargs("FIRST=%h", first)) first = 5'h19;
  handle = $fopen(stim_file, "r");
  check(handle != 0, "stimulus file opens");
  while (count < SAMPLES_MAX && $fscanf(handle, "%h", value) == 1) begin
    stimulus[count] = sample_t'(value);
    stimulus_flag[count] = value[8];
    count++;
  end
  $fclose(handle);
  check(count == ms * khz, $sformatf("stimulus holds %0d samples", count));
  slot_cfg[0] = '{base: base, spacing: spacing, first_slot: first, chip_rate: '0};
  tap_gap = 1;
  tap_enable = 1'b1;
  start = sidx_t'(SAMPLES_MAX);
  while (next_index + 64 > start) start += sidx_t'(SAMPLES_MAX);
  setup_capture(ms, khz, start, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(2 * SAMPLES_MAX + 100000);
  check(u_dut.cap_state == CAP_COMPLETE, "snapshot complete");
  check(snapshot_matches(start, ms * khz, SNAP_ADDR), "snapshot layout");
  tap_enable = 1'b0;
  reg_write(REG_ACQ_SLOT_MASK, 32'(mask));
  reg_write(REG_ACQ_RATE, 32'(rate));
  reg_write(REG_ACQ_SHIFT, 32'(shift));
  reg_write(REG_ACQ_NC, 32'd1);
  // A rate word off the capture rate is refused. The early end of a slot that it would
  // cause is still run, with the check held off from the testbench.
  if ($test$plusargs("FORCE_RATE")) begin
    command(2, CMD_RATE_MISMATCH);
    force u_dut.u_regs.rate_mismatch_r = 1'b0;
  end
  out_handle = $fopen(out_file, "w");
  fork
    command(2, CMD_OK);
    correlator(NUM_SLOTS'(mask), ms, out_handle);
  join
  $fclose(out_handle);
  repeat (20) @(negedge clk);
  reg_read(REG_ACQ_STATUS, status_word);
  check(status_word[9:8] == 2'd2 && status_word[13:12] == 2'd0, $sformatf("search done, status %08h", status_word));
  check(done_irqs == 2, "done interrupts of the capture and the search");
  // Resampling time of the second slot, from the handoff of the first one
  if (slot_cycles.size() >= 2) begin
    $display("slot offers at cycles %p, snapshot %0d samples", slot_cycles, ms * khz);
  end
endtask

// Core reset in a capture and in a search, each followed by a request in the first cycle
task automatic test_resets();
  logic [31:0] value;
  reg_rsp_t rsp;
  fill_random_stimulus();
  tap_enable = 1'b1;
  tap_gap = 1;
  aw_ready_pct = 50;
  setup_capture(1, 8000, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  repeat (3000) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  reg_bus.req = '{valid: 1'b1, write: 1'b0, addr: WIN_ACQ + REG_ACQ_STATUS, wdata: '0};
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  check(!reg_bus.rsp.valid, "no response in reset");
  do @(posedge clk); while (!reg_bus.rsp.valid);
  #1;
  check(reg_bus.rsp.rdata == 32'd0, "status idle after a core reset");
  @(negedge clk);
  reg_bus.req = '0;
  aw_ready_pct = 100;
  command(2, CMD_BAD_ARG);
  setup_capture(1, 8000, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(400000);
  check(u_dut.cap_state == CAP_COMPLETE, "capture after a core reset completes");
  // Reset in the middle of a search, with the rate word of the 8,000 kHz snapshot
  reg_write(REG_ACQ_SLOT_MASK, 32'h3);
  reg_write(REG_ACQ_RATE, 32'h20C4_9BA6);
  command(2, CMD_OK);
  wait (u_dut.fill_active_r);
  repeat (500) @(posedge clk);
  reset_dut(2);
  reg_read(REG_ACQ_STATUS, value);
  check(value == 32'd0, "status idle after a reset in a search");
  check(!rd_ar_valid && !slot_valid && !bb_valid, "front quiet after reset");
  command(2, CMD_BAD_ARG);
  setup_capture(1, 8000, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(400000);
  check(u_dut.cap_state == CAP_COMPLETE, "capture after a reset in a search completes");

  // A reset of one cycle in a capture, driven from the rising edge as at the
  // top level
  aw_ready_pct = 50;
  setup_capture(1, 8000, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  repeat (3000) @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  aw_ready_pct = 100;
  reg_read(REG_ACQ_STATUS, value);
  check(value == 32'd0, "status idle after a one-cycle reset");
  setup_capture(1, 8000, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(400000);
  check(u_dut.cap_state == CAP_COMPLETE, "capture after a one-cycle reset completes");
endtask

// A read error ends the search as aborted with cause 2, a correlator error with cause 1
task automatic test_search_errors();
  logic [31:0] value;
  int offers = 0;
  fill_random_stimulus();
  tap_enable = 1'b1;
  tap_gap = 1;
  setup_capture(1, 8000, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(400000);
  check(u_dut.cap_state == CAP_COMPLETE, "snapshot complete");
  tap_enable = 1'b0;
  read_error_addr = SNAP_ADDR + 40'd256;
  reg_write(REG_ACQ_SLOT_MASK, 32'h1);
  reg_write(REG_ACQ_RATE, 32'h20C4_9BA6);
  command(2, CMD_OK);
  while (!slot_valid) @(negedge clk);
  slot_ready = 1'b1;
  @(negedge clk);
  slot_ready = 1'b0;
  slot_release = 1'b1;
  @(negedge clk);
  slot_release = 1'b0;
  corr_done = 1'b1;
  @(negedge clk);
  corr_done = 1'b0;
  repeat (10) @(negedge clk);
  reg_read(REG_ACQ_STATUS, value);
  check(value[9:8] == 2'd3 && value[13:12] == 2'd2, $sformatf("read error ends the search aborted, status %08h", value));
  check(error_irqs == 1 && done_irqs == 1, "error interrupt of the search");
  read_error_addr = '1;
  // Correlator error after the first slot: the second is finished but never offered
  reg_write(REG_ACQ_SLOT_MASK, 32'h7);
  command(2, CMD_OK);
  while (!slot_valid) @(negedge clk);
  slot_ready = 1'b1;
  @(negedge clk);
  slot_ready = 1'b0;
  offers++;
  repeat (200) @(negedge clk);
  corr_error = 1'b1;
  @(negedge clk);
  corr_error = 1'b0;
  reg_read(REG_ACQ_STATUS, value);
  check(value[14] && value[9:8] == 2'd1, $sformatf("search drains after a correlator error, status %08h", value));
  while (u_dut.srch_state_r == SRCH_RUNNING) begin
    @(negedge clk);
    if (slot_valid) offers++;
    progress();
  end
  reg_read(REG_ACQ_STATUS, value);
  check(value[9:8] == 2'd3 && value[13:12] == 2'd1 && !value[14], $sformatf("correlator error, status %08h", value));
  check(offers == 1, "no slot offered after the error");
  check(error_irqs == 2, "error interrupt of the second search");
  command(2, CMD_OK);
endtask

`else
// Front and correlator together: a search ends done with a record per slot.
// The budget case is use case 2: 14 slots at 5 kHz over a 10 ms snapshot.
task automatic test_integration();
  logic [31:0] value;
  int waited = 0;
  int ms = 2;
  int khz = 8000;
  int mask = 32'h2001;
  int budget = 0;
  int rate;
  int slots = 0;
  void'($value$plusargs("MS=%d", ms));
  void'($value$plusargs("KHZ=%d", khz));
  void'($value$plusargs("MASK=%h", mask));
  void'($value$plusargs("BUDGET=%d", budget));
  for (int s = 0; s < NUM_SLOTS; s++) slots += mask[s];
  rate = int'((64'd1024000 << 32) / 64'(khz * 1000));
  fill_random_stimulus();
  tap_enable = 1'b1;
  tap_gap = 1;
  slot_cfg[0] = '{base: 32'h0200_0000, spacing: 32'h1200_0000, first_slot: -5'sd7, chip_rate: '0};
  setup_capture(ms, khz, next_index + 100, SNAP_ADDR);
  command(1, CMD_OK);
  wait_capture_end(2 * SAMPLES_MAX + 100000);
  check(u_dut.cap_state == CAP_COMPLETE, "snapshot complete");
  tap_enable = 1'b0;
  reg_write(REG_ACQ_SLOT_MASK, 32'(mask));
  reg_write(REG_ACQ_RATE, 32'(rate));
  reg_write(REG_ACQ_SHIFT, 32'd16);
  reg_write(REG_ACQ_NC, 32'(ms));
  reg_write(REG_ACQ_CFAR, 32'h0000_4000);
  reg_write(REG_ACQ_RESULT_LO, 32'h0010_0000);
  command(2, CMD_OK);
  while (u_dut.srch_state_r == SRCH_RUNNING && waited < 8000000) begin
    @(negedge clk);
    waited++;
    if (waited % 1000 == 0) progress();
  end
  reg_read(REG_ACQ_STATUS, value);
  check(value[9:8] == 2'd2, $sformatf("search with the correlator done, status %08h after %0d cycles", value,
                                     waited));
  check(result_bursts == slots, $sformatf("one result record per slot, %0d bursts", result_bursts));
  check(done_irqs == 2 && error_irqs == 0, "done interrupts of the capture and the search");
  $display("search of %0d slots over %0d ms at %0d kHz: %0d cycles (%.3f ms at 333 MHz)", slots, ms, khz, waited,
           real'(waited) / 333.0e3);
  if (budget > 0) begin
    check(waited <= budget, $sformatf("search within %0d cycles", budget));
  end
endtask
`endif

task automatic run_test(input string name);
  unique case (name)
    "capture": test_capture();
    "aborts": test_aborts();
    "refusals": test_refusals();
`ifndef WITH_CORR
    "search": test_search();
    "resets": test_resets();
    "search_errors": test_search_errors();
`else
    "integration": test_integration();
`endif
    default: check(1'b0, {"unknown test ", name});
  endcase
endtask
