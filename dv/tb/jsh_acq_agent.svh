// Host side of the acquisition window: captures, searches, and their checks against the model

class jsh_acq_agent;
  jsh_env env;
  jsh_acq_model model;

  // Capture in force
  int band = 0;
  int capture_ms = 1;
  int khz = 20000;
  longint unsigned start = 0;
  bit [AXI_ADDR_W-1:0] snapshot_addr = 40'h20_0000_0000;
  longint unsigned length = 0;

  // Search in force
  bit [NUM_SLOTS-1:0] slot_mask = '0;
  int doppler_centre = 0;
  int half_rows = 10;
  int nc_blocks = 1;
  int alpha = 966;
  bit [31:0] rate = 32'h0D1B_7176;
  int shift = 14;
  bit [AXI_ADDR_W-1:0] result_addr = 40'h30_0000_0000;
  longint unsigned search_cycles = 0;

  // Lowest C/N0 that the truth check asks to be found
  real truth_cn0 = 39.0;

  function new(jsh_env env);
    this.env = env;
    model = new();
  endfunction

  static function bit [31:0] rate_word(real rate_hz);
    return 32'(longint'($floor(4294967296.0 * 1.024e6 / rate_hz + 0.5)));
  endfunction

  task write(bit [15:0] offset, bit [31:0] value);
    env.bus.write_ok(WIN_ACQ + offset, value);
  endtask

  task status(output bit [31:0] value);
    env.bus.read_ok(WIN_ACQ + REG_ACQ_STATUS, value);
  endtask

  // Command write; code is CMD_OK when accepted and the refusal code otherwise
  task command(int op, output bit [3:0] code);
    bit [1:0] resp;
    bit [31:0] refusal;
    env.bus.write(WIN_ACQ + REG_ACQ_CMD, 32'(op), resp);
    code = CMD_OK;
    if (resp == 2'b00) return;
    env.bus.read_ok(REG_REFUSAL, refusal);
    code = refusal[3:0];
    if (resp != 2'b10)
      jsh_check::fail($sformatf("ACQ_CMD op %0d answered %0d", op, resp));
    if (refusal[31:16] != WIN_ACQ + REG_ACQ_CMD)
      jsh_check::fail($sformatf("REFUSAL 0x%08h does not name ACQ_CMD", refusal));
  endtask

  task expect_refused(int op, bit [3:0] want, string what);
    bit [3:0] code;
    command(op, code);
    if (code != want) jsh_check::fail($sformatf("%s: result %0d, expected %0d", what, code, want));
  endtask

  // Capture of a snapshot that starts a little after the sample the band has reached
  task start_capture(int ms, output bit [3:0] code, input real lead_us = 100.0);
    bit [31:0] index;
    capture_ms = ms;
    khz = int'($floor(env.cfg.bands[band].rate_hz / 1000.0 + 0.5));
    env.bus.read_ok(env.input_reg(band, REG_IN_INDEX_LO), index);
    start = longint'(index) + longint'(lead_us * 1.0e-6 * env.cfg.bands[band].rate_hz);
    length = longint'(ms) * longint'(khz);
    write(REG_ACQ_CAP_CFG, {19'b0, 5'(ms), 7'b0, 1'(band)});
    write(REG_ACQ_CAP_KHZ, 32'(khz));
    write(REG_ACQ_CAP_START_LO, start[31:0]);
    write(REG_ACQ_CAP_START_HI, {16'b0, start[47:32]});
    write(REG_ACQ_CAP_ADDR_LO, snapshot_addr[31:0]);
    write(REG_ACQ_CAP_ADDR_HI, {24'b0, snapshot_addr[39:32]});
    command(1, code);
  endtask

  // Waits until the capture is complete or aborted and has drained
  task wait_capture(output int state, output int cause, input int max_us = 30000);
    bit [31:0] value;
    for (int k = 0; k < max_us / 5; k++) begin
      status(value);
      state = value[1:0];
      cause = value[6:4];
      if ((state == 2 || state == 3) && !value[2]) return;
      #(5us);
    end
    jsh_check::fail($sformatf("capture neither complete nor drained after %0d us", max_us));
  endtask

  // The snapshot in memory against the samples that entered the design
  function void check_snapshot();
    bit [63:0] want;
    int errors = 0;
    if (env.model.bands[band].samples.size() < start + length) begin
      jsh_check::fail("the model has not seen every sample of the snapshot");
      return;
    end
    // Groups of 64 samples in eight sample beats and a flag beat. Only the
    // flags of the filling after the last sample are checked here, because
    // the model has no blank flags.
    for (longint w = 0; w < 9 * ((length + 63) / 64); w++) begin
      bit [63:0] got;
      bit [63:0] care;
      longint group = w / 9;
      longint k = w % 9;
      want = '0;
      care = '1;
      got  = env.mem.read_word(snapshot_addr + 8 * w);
      if (k < 8) begin
        for (int j = 0; j < 8; j++)
          if (64 * group + 8 * k + j < length)
            want[8*j+:8] = env.model.bands[band].notched_sample(start + 64 * group + 8 * k + j);
      end else begin
        for (int j = 0; j < 64; j++) care[j] = (64 * group + j >= length);
      end
      if ((got & care) != want && errors++ < 5)
        jsh_check::fail($sformatf("snapshot beat %0d is 0x%016h, expected 0x%016h", w, got, want));
    end
    $display("snapshot of %0d samples from %0d checked, %0d beats wrong", length, start, errors);
  endfunction

  task start_search(output bit [3:0] code);
    write(REG_ACQ_SLOT_MASK, 32'(slot_mask));
    write(REG_ACQ_DOPPLER, {16'b0, 8'(half_rows), 8'(doppler_centre)});
    write(REG_ACQ_NC, 32'(nc_blocks));
    write(REG_ACQ_CFAR, 32'(alpha));
    write(REG_ACQ_RESULT_LO, result_addr[31:0]);
    write(REG_ACQ_RESULT_HI, {24'b0, result_addr[39:32]});
    write(REG_ACQ_RATE, rate);
    write(REG_ACQ_SHIFT, 32'(shift));
    // Only the acquisition interrupts drive o_irq while the search runs
    env.bus.write_ok(REG_IRQ_ENABLE, (32'(1) << IRQ_ACQ_DONE) | (32'(1) << IRQ_ACQ_ERROR));
    env.bus.write_ok(REG_IRQ_STATUS, '1);
    search_cycles = env.core_vif.cycles;
    command(2, code);
  endtask

  // Waits for the interrupt that ends the search and the search state behind it
  task wait_search(output int state, output int cause, input real max_ms = 25.0);
    bit [31:0] value;
    longint unsigned limit;
    limit = env.core_vif.cycles + longint'(max_ms * 333.0e3);
    while (env.core_vif.irq !== 1'b1 && env.core_vif.cycles < limit) @(posedge env.core_vif.clk);
    search_cycles = env.core_vif.cycles - search_cycles;
    if (env.core_vif.irq !== 1'b1) jsh_check::fail($sformatf("no search interrupt in %.1f ms", max_ms));
    status(value);
    state = value[9:8];
    cause = value[13:12];
    for (int k = 0; k < 200 && value[14]; k++) begin
      #(1us);
      status(value);
      state = value[9:8];
      cause = value[13:12];
    end
    env.bus.write_ok(REG_IRQ_ENABLE, '1);
    $display("search of slots 0x%04h: %0d core cycles (%.3f ms) from the command to the interrupt",
             slot_mask, search_cycles, real'(search_cycles) * 3.0e-6);
  endtask

  function void run_model();
    byte unsigned snapshot[$];
    bit [31:0] words[NUM_SLOTS];
    for (longint m = 0; m < length; m++) snapshot.push_back(env.model.bands[band].notched_sample(start+m));
    foreach (words[i]) words[i] = env.model.bands[band].slot_carrier(i);
    model.front.rate = rate;
    model.front.shift = shift;
    model.slot_mask = slot_mask;
    model.doppler_centre = doppler_centre;
    model.half_rows = half_rows;
    model.nc_blocks = nc_blocks;
    model.alpha = alpha;
    model.search(snapshot, words, capture_ms);
  endfunction

  // Every word of the result table against the model, and nothing outside the mask
  function void check_results();
    bit [AXI_ADDR_W-1:0] addr;
    run_model();
    for (int slot = 0; slot < 16; slot++) begin
      for (int w = 0; w < 8; w++) begin
        addr = result_addr + 64 * slot + 8 * w;
        if (slot < NUM_SLOTS && slot_mask[slot])
          jsh_check::expect_equal(env.mem.read_word(addr), model.records[slot][w],
                                  $sformatf("result of slot %0d word %0d", slot, w));
        else if (env.mem.words.exists(addr[AXI_ADDR_W-1:3]))
          jsh_check::fail($sformatf("result written for slot %0d outside the mask", slot));
      end
    end
  endfunction

  // Satellites in searched slots must appear within two cells and one row of their truth
  function void check_truth();
    jsh_sat sat;
    real truth_cell;
    real doppler;
    real distance;
    real offset_hz;
    bit found;
    int slot;
    longint unsigned driven_at_start;
    // The driver counts samples from its own start, the design from its last core reset and
    // without the samples an ADC reset flushed
    driven_at_start = start + env.adc[band].driven - env.monitor[band].count;
    foreach (env.scenario.sats[k]) begin
      sat = env.scenario.sats[k];
      slot = sat.slot + 7;
      if (sat.band != band || !slot_mask[slot] || sat.cn0_dbhz < truth_cn0) continue;
      doppler = env.adc[band].doppler_at(sat, driven_at_start);
      if (doppler < (doppler_centre - half_rows) * 500.0 - 250.0 ||
          doppler > (doppler_centre + half_rows) * 500.0 + 250.0)
        continue;
      truth_cell = -2.0 * env.adc[band].code_at(sat, driven_at_start) * 1024.0 / 511.0;
      truth_cell = truth_cell - 2048.0 * $floor(truth_cell / 2048.0);
      found = 0;
      for (int e = 0; e < model.lists[slot].size(); e++) begin
        distance = real'(model.lists[slot][e].code_cell) - truth_cell;
        distance = distance - 2048.0 * $floor((distance + 1024.0) / 2048.0);
        offset_hz = model.lists[slot][e].doppler * 500.0 - doppler;
        if (distance <= 2.0 && distance >= -2.0 && offset_hz <= 500.0 && offset_hz >= -500.0)
          found = 1;
      end
      $display("satellite %0d slot %0d at %.1f dB-Hz: cell %.2f, %.1f Hz, %s", sat.id, sat.slot,
               sat.cn0_dbhz, truth_cell, doppler, found ? "found" : "missed");
      if (!found) jsh_check::fail($sformatf("satellite %0d not in the results of its slot", sat.id));
    end
  endfunction

  // Forget what the checks have covered, so that the closing memory check sees only records
  function void release_memory();
    bit [AXI_ADDR_W-1:0] addr;
    foreach (env.mem.words[word]) begin
      addr = {word, 3'b0};
      if ((addr >= snapshot_addr && addr < snapshot_addr + 40'h10_0000) ||
          (addr >= result_addr && addr < result_addr + 40'h1000))
        env.mem.words.delete(word);
    end
    env.mem.bursts_by_id.delete(int'(AXI_ID_CAPTURE));
    env.mem.bursts_by_id.delete(int'(AXI_ID_ACQ_RESULT));
  endfunction
endclass
