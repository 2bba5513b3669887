// Register bus tests

// AXI4-Lite writes and reads to every unit window with no idle cycle: each valid stays high
// and takes the next request's address and data in the cycle after its handshake. Expected
// values are the register fields of the interface specification.
class jsh_test_reg_back_to_back extends jsh_error_test;
  typedef struct {
    bit [15:0] addr;
    bit [31:0] data;
    bit [31:0] expect_data;
    bit [1:0]  expect_resp;
    string     what;
  } access_t;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam int STREAM_CYCLES = 20000;

  int held_cycles;
  int handshakes;

  function new(string name = "reg_back_to_back");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
    end
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  function access_t access(bit [15:0] addr, bit [31:0] data, bit [31:0] expect_data,
                           bit [1:0] expect_resp, string what);
    access_t item;
    item.addr = addr;
    item.data = data;
    item.expect_data = expect_data;
    item.expect_resp = expect_resp;
    item.what = what;
    return item;
  endfunction

  // One register of every unit window, written with a pattern of the round and read back
  // with the fields that the register keeps
  function void window_writes(int round, ref access_t list[$]);
    bit [31:0] pattern;
    pattern = 32'h5A00_0000 + 32'(round) * 32'h0001_0101;
    list.push_back(access(REG_SCRATCH, pattern, pattern, OKAY, "SCRATCH"));
    for (int b = 0; b < 2; b++) begin
      if (b < NUM_BANDS) begin
        list.push_back(access(env.input_reg(b, REG_IN_AGC_WINDOW), 32'(1000 + 16 * round + b),
                              32'(1000 + 16 * round + b), OKAY, "IN_AGC_WINDOW"));
        list.push_back(access(env.nco_reg(b, REG_NCO_RATIO0 + 16'(4 * 13)), pattern ^ 32'(b),
                              pattern ^ 32'(b), OKAY, "NCO_RATIO13"));
        list.push_back(access(env.nco_reg(b, REG_NCO_CODE_BIAS0 + 16'(4 * 2)), pattern + 32'(b),
                              {16'h0, 16'(pattern + 32'(b))}, OKAY, "NCO_CODE_BIAS2"));
        list.push_back(access(env.tic_reg(b, REG_TIC_PERIOD), 32'(20000 + 64 * round + b),
                              32'(20000 + 64 * round + b), OKAY, "TIC_PERIOD"));
      end else begin
        list.push_back(access(env.input_reg(b, REG_IN_AGC_WINDOW), pattern, 0, SLVERR,
                              "IN_AGC_WINDOW of a missing band"));
        list.push_back(access(env.nco_reg(b, REG_NCO_RATIO0), pattern, 0, SLVERR,
                              "NCO_RATIO0 of a missing band"));
      end
    end
    list.push_back(access(sched_reg(REG_CMD_DOPPLER), ~pattern, ~pattern, OKAY, "CMD_DOPPLER"));
    list.push_back(access(sched_reg(REG_CMD_CODE_FRAC), pattern + 32'h77, pattern + 32'h77, OKAY,
                          "CMD_CODE_FRAC"));
    list.push_back(access(sched_reg(REG_CMD_CODE_CHIP), 32'hFFFF_FE00 + 32'(round), 32'(round), OKAY,
                          "CMD_CODE_CHIP"));
    list.push_back(access(WIN_LOOP + REG_LOOP_PROFILE0 + 3 * LOOP_PROFILE_STRIDE, ~pattern,
                          {11'h0, 21'(~pattern)}, OKAY, "PLL_PROP of profile 3"));
    list.push_back(access(WIN_LOOP + REG_LOOP_LOST_MS, pattern + 32'h300, {16'h0, 16'(pattern + 32'h300)},
                          OKAY, "LOST_MS"));
    list.push_back(access(WIN_MTM + REG_MTM_PATTERN, ~pattern, {2'b0, 30'(~pattern)}, OKAY,
                          "MTM_PATTERN"));
    list.push_back(access(WIN_ACQ + REG_ACQ_SLOT_MASK, ~pattern, {18'h0, 14'(~pattern)}, OKAY,
                          "ACQ_SLOT_MASK"));
    for (int b = 0; b < NUM_BANDS; b++) begin
      list.push_back(access(WIN_CAL + REG_CAL_LATENCY + 16'(64 * b), pattern + 32'(b),
                            {24'h0, 8'(pattern + 32'(b))}, OKAY, "CAL_LATENCY"));
    end
    list.push_back(access(16'h0600, pattern, 0, SLVERR, "hole between the input and NCO windows"));
  endfunction

  // Read-only registers and holes whose values the specification fixes for this run
  function void fixed_reads(ref access_t list[$]);
    list.push_back(access(REG_ID, 0, JSH_ID_VALUE, OKAY, "ID"));
    list.push_back(access(REG_BUILD, 0, {16'b0, 8'(NUM_CHANNELS), 4'(NUM_LANES), 4'(NUM_BANDS)}, OKAY,
                          "BUILD"));
    list.push_back(access(sched_reg(REG_CMD_RESULT), 0, 0, OKAY, "CMD_RESULT"));
    list.push_back(access(sched_reg(REG_ACTIVE_LO), 0, 0, OKAY, "ACTIVE_LO"));
    list.push_back(access(chan_reg(0, REG_CH_STATE), 0, 0, OKAY, "CH_STATE of channel 0"));
    list.push_back(access(chan_reg(NUM_CHANNELS - 1, REG_CH_STATE), 0, 0, OKAY,
                          "CH_STATE of the last channel"));
    list.push_back(access(chan_reg(NUM_CHANNELS, REG_CH_STATE), 0, 0, SLVERR,
                          "CH_STATE past the last channel"));
    list.push_back(access(WIN_LOOP + REG_LOOP_CH0, 0, 0, OKAY, "LOOP_CH_STATE of channel 0"));
    list.push_back(access(WIN_MEAS + REG_REC_DROPPED, 0, 0, OKAY, "REC_DROPPED"));
    list.push_back(access(WIN_MTM + REG_MTM_FIFO_STATUS, 0, 0, OKAY, "MTM_FIFO_STATUS"));
    list.push_back(access(WIN_MTM + REG_MTM_CH0, 0, 0, OKAY, "MTM_CH of channel 0"));
    list.push_back(access(WIN_ACQ + REG_ACQ_STATUS, 0, 0, OKAY, "ACQ_STATUS"));
    list.push_back(access(WIN_CAL + REG_CAL_STATUS, 0, 0, OKAY, "CAL_STATUS of band 0"));
    list.push_back(access(16'h0300, 0, 0, SLVERR, "hole in the host window"));
    for (int b = 0; b < NUM_BANDS; b++) begin
      list.push_back(access(env.input_reg(b, REG_IN_STATUS), 0, 0, OKAY, "IN_STATUS"));
      list.push_back(access(env.nco_reg(b, REG_NCO_BIAS_STATUS), 0, 0, OKAY, "NCO_BIAS_STATUS"));
      list.push_back(access(env.tic_reg(b, REG_TIC_COUNT), 0, 0, OKAY, "TIC_COUNT"));
    end
  endfunction

  function void as_reads(access_t writes[$], ref access_t list[$]);
    foreach (writes[k]) list.push_back(access(writes[k].addr, 0, writes[k].expect_data,
                                              writes[k].expect_resp, writes[k].what));
  endfunction

  // Valid is dropped only after the last handshake of the stream
  task write_stream(access_t list[$]);
    virtual jsh_axil_if vif = env.bus.vif;
    int aw_next = 0;
    int w_next = 0;
    int answered = 0;
    int cycles = 0;
    if (list.size() == 0) return;
    vif.bready  <= 1;
    vif.wstrb   <= '1;
    vif.awvalid <= 1;
    vif.awaddr  <= list[0].addr;
    vif.wvalid  <= 1;
    vif.wdata   <= list[0].data;
    while (answered < list.size()) begin
      @(posedge vif.clk);
      if (vif.awvalid === 1'b1) held_cycles++;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        handshakes++;
        aw_next++;
        if (aw_next < list.size()) vif.awaddr <= list[aw_next].addr;
        else vif.awvalid <= 0;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_next++;
        if (w_next < list.size()) vif.wdata <= list[w_next].data;
        else vif.wvalid <= 0;
      end
      if (vif.bvalid === 1'b1) begin
        env.model.reg_write(list[answered].addr, list[answered].data, vif.bresp);
        env.bus.accesses++;
        if (vif.bresp != list[answered].expect_resp)
          jsh_check::fail($sformatf("write %0d of the stream, %s (0x%04h): BRESP %0d, expected %0d",
                                    answered, list[answered].what, list[answered].addr, vif.bresp,
                                    list[answered].expect_resp));
        answered++;
      end
      if (++cycles > STREAM_CYCLES) begin
        jsh_check::fatal($sformatf("write stream stuck after %0d of %0d responses", answered,
                                   list.size()));
        break;
      end
    end
    vif.bready <= 0;
  endtask

  task read_stream(access_t list[$]);
    virtual jsh_axil_if vif = env.bus.vif;
    int ar_next = 0;
    int answered = 0;
    int cycles = 0;
    if (list.size() == 0) return;
    vif.rready  <= 1;
    vif.arvalid <= 1;
    vif.araddr  <= list[0].addr;
    while (answered < list.size()) begin
      @(posedge vif.clk);
      if (vif.arvalid === 1'b1) held_cycles++;
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        handshakes++;
        ar_next++;
        if (ar_next < list.size()) vif.araddr <= list[ar_next].addr;
        else vif.arvalid <= 0;
      end
      if (vif.rvalid === 1'b1) begin
        env.model.reg_read(list[answered].addr, vif.rdata, vif.rresp);
        env.bus.accesses++;
        if (vif.rresp != list[answered].expect_resp || vif.rdata != list[answered].expect_data)
          jsh_check::fail($sformatf(
                          "read %0d of the stream, %s (0x%04h): 0x%08h with RRESP %0d, expected 0x%08h with %0d",
                          answered, list[answered].what, list[answered].addr, vif.rdata, vif.rresp,
                          list[answered].expect_data, list[answered].expect_resp));
        answered++;
      end
      if (++cycles > STREAM_CYCLES) begin
        jsh_check::fatal($sformatf("read stream stuck after %0d of %0d responses", answered,
                                   list.size()));
        break;
      end
    end
    vif.rready <= 0;
  endtask

  task scenario_body();
    access_t first[$];
    access_t second[$];
    access_t reads[$];
    access_t fixed[$];
    int requests;

    window_writes(1, first);
    window_writes(2, second);
    as_reads(first, reads);
    fixed_reads(fixed);
    requests = first.size() + reads.size() + second.size() + fixed.size();

    env.bus.lock.get();

    // Writes alone, then reads alone
    write_stream(first);
    read_stream(reads);

    // Both at once: new values into every window while the fixed registers are read, so
    // requests of both kinds wait in the slave together
    fork
      write_stream(second);
      read_stream(fixed);
    join

    // The second round of values
    reads.delete();
    as_reads(second, reads);
    read_stream(reads);
    requests += reads.size();

    env.bus.lock.put();

    if (handshakes != requests)
      jsh_check::fail($sformatf("%0d address handshakes for %0d requests", handshakes, requests));
    $display("%0d back-to-back register requests, valid held for %0d cycles", requests, held_cycles);
    #(2us);
  endtask
endclass
