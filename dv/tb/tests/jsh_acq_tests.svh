// Acquisition tests: captures and searches against the model, aborts, refusals, resets and timing

virtual class jsh_acq_test extends jsh_error_test;
  jsh_acq_agent acq;
  int capture_ms = 2;
  int nc_blocks = 2;
  int alpha = 2644;
  int half_rows = 10;
  real truth_cn0 = 45.0;
  bit [NUM_SLOTS-1:0] slot_mask = '0;
  // Readback memory: cycles to the first beat and percent of cycles with a beat; -1 draws
  // them from the seed
  int read_latency = -1;
  int read_valid_pct = -1;
  // Write backpressure drawn from the seed unless a test sets it
  bit random_writes = 1;
  int shift = 14;
  // Share of a searched slot's outputs that its record may count as clipped. Noise at the
  // nominal level clips about one in 7,000, and 40 MS/s at the same shift about one in 100.
  real clipped_low = 0.0;
  real clipped_high = 0.05;

  function new(string name);
    super.new(name);
    cfg.scenario_path = case_file("acq_slots.scn");
    cfg.watchdog_cycles = 12_000_000;
  endfunction

  // Slots that hold a satellite of band 0, as slot indices
  function bit [NUM_SLOTS-1:0] occupied_slots();
    jsh_scenario scenario = new();
    bit [NUM_SLOTS-1:0] mask = '0;
    scenario.load(cfg.scenario_path);
    foreach (scenario.sats[k]) if (scenario.sats[k].band == 0) mask[scenario.sats[k].slot+7] = 1;
    return mask;
  endfunction

  task capture_ok(int ms);
    bit [3:0] code;
    int state;
    int cause;
    acq.start_capture(ms, code, real'($urandom_range(20, 300)));
    if (code != CMD_OK) jsh_check::fail($sformatf("capture refused with %0d", code));
    acq.wait_capture(state, cause, ms * 1000 + 2000);
    if (state != 2 || cause != 0)
      jsh_check::fail($sformatf("capture ended in state %0d with cause %0d", state, cause));
    acq.check_snapshot();
  endtask

  function void configure_search();
    acq.slot_mask = slot_mask;
    acq.nc_blocks = nc_blocks;
    acq.alpha = alpha;
    acq.half_rows = half_rows;
    acq.truth_cn0 = truth_cn0;
    acq.shift = shift;
    acq.rate = jsh_acq_agent::rate_word(cfg.bands[0].rate_hz);
  endfunction

  task search_ok();
    bit [3:0] code;
    int state;
    int cause;
    configure_search();
    acq.start_search(code);
    if (code != CMD_OK) jsh_check::fail($sformatf("search refused with %0d", code));
    acq.wait_search(state, cause);
    if (state != 2 || cause != 0)
      jsh_check::fail($sformatf("search ended in state %0d with cause %0d", state, cause));
    acq.check_results();
    acq.check_truth();
    check_clipped();
  endtask

  // The records already match the model word by word, so this judges the count itself
  function void check_clipped();
    int outputs;
    int count;
    outputs = 1024 * capture_ms;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!slot_mask[slot]) continue;
      count = int'(acq.model.records[slot][1][63:51]);
      $display("slot %0d: %0d of %0d baseband outputs clipped", slot, count, outputs);
      if (real'(count) < clipped_low * outputs || real'(count) > clipped_high * outputs)
        jsh_check::fail($sformatf("slot %0d counts %0d clipped outputs, expected %.0f to %.0f",
                                  slot, count, clipped_low * outputs, clipped_high * outputs));
    end
  endfunction

  // After an abort the snapshot is incomplete, so a search is refused
  task expect_search_refused(string what);
    bit [3:0] code;
    acq.slot_mask = 14'h0001;
    acq.start_search(code);
    if (code != CMD_BAD_ARG)
      jsh_check::fail($sformatf("search after %s: result %0d, expected BAD_ARG", what, code));
    env.bus.write_ok(REG_IRQ_ENABLE, '1);
  endtask

  task expect_abort(int causes[$], string what, int max_us = 8000);
    int state;
    int cause;
    acq.wait_capture(state, cause, max_us);
    $display("%s: capture state %0d, cause %0d", what, state, cause);
    if (state != 3 || !(cause inside {causes}))
      jsh_check::fail($sformatf("%s: capture state %0d cause %0d, expected aborted with %p", what,
                                state, cause, causes));
    expect_irq(IRQ_ACQ_ERROR, 1, what);
    expect_search_refused(what);
  endtask

  task scenario_body();
    acq = new(env);
    if (read_latency < 0) read_latency = $urandom_range(0, 250);
    if (read_valid_pct < 0) read_valid_pct = $urandom_range(60, 100);
    env.mem.r_latency = read_latency;
    env.mem.r_valid_pct = read_valid_pct;
    if (random_writes) begin
      env.mem.aw_ready_pct = $urandom_range(50, 100);
      env.mem.w_ready_pct = $urandom_range(70, 100);
      env.mem.b_delay_max = $urandom_range(0, 40);
    end
    $display("readback %0d cycles late with beats in %0d%% of cycles; AWREADY %0d%%, WREADY %0d%%",
             read_latency, read_valid_pct, env.mem.aw_ready_pct, env.mem.w_ready_pct);
    acq_body();
    acq.release_memory();
  endtask

  pure virtual task acq_body();
endclass

// Satellites of a NumPy scenario found in the right cells, every result word bit-exact
class jsh_test_acq_search extends jsh_acq_test;
  function new(string name, string scenario, real rate_hz, int ms, int nc, int alpha,
               real truth_cn0, int half_rows = 10);
    super.new(name);
    cfg.scenario_path = case_file(scenario);
    cfg.bands[0].rate_hz = rate_hz;
    capture_ms = ms;
    nc_blocks = nc;
    this.alpha = alpha;
    this.truth_cn0 = truth_cn0;
    this.half_rows = half_rows;
  endfunction

  function void setup();
    slot_mask = occupied_slots();
    // One empty slot as well, so that a noise-only record is compared too
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (!slot_mask[i]) begin
        slot_mask[i] = 1;
        break;
      end
    end
  endfunction

  task acq_body();
    capture_ok(capture_ms);
    search_ok();
  endtask
endclass

// Use case 2: 14 slots at +/-5 kHz in 500 Hz rows over a 10 ms snapshot within 15 ms
class jsh_test_acq_throughput extends jsh_test_acq_search;
  function new(string name = "acq_throughput");
    super.new(name, "acq_full.scn", 20.0e6, 10, 10, 966, 39.0);
    cfg.watchdog_cycles = 20_000_000;
    read_latency = 200;
    read_valid_pct = 90;
    random_writes = 0;
  endfunction

  function void setup();
    slot_mask = '1;
  endfunction

  task acq_body();
    real ms;
    super.acq_body();
    ms = real'(acq.search_cycles) * 3.0e-6;
    $display("use case 2 search time: %.3f ms of core time at 333 MHz (limit 15 ms)", ms);
    if (ms > 15.0) jsh_check::fail($sformatf("search took %.3f ms", ms));
  endtask
endclass

// The baseband 8 times too loud (ACQ_SHIFT 3 below the nominal 14): noise of 256 LSB rms per
// part clips about 86% of the outputs, and every record counts them
class jsh_test_acq_clipped extends jsh_test_acq_search;
  function new(string name = "acq_clipped");
    super.new(name, "acq_slots.scn", 20.0e6, 2, 2, 2644, 100.0);
    shift = 11;
    clipped_low = 0.75;
    clipped_high = 0.95;
  endfunction
endclass

// Abort causes, each followed by a refused search
class jsh_test_acq_abort extends jsh_acq_test;
  string kind;

  function new(string name, string kind);
    super.new(name);
    this.kind = kind;
  endfunction

  function void setup();
    if (kind == "overrun") begin
      expect_overrun[0] = 0;
      expect_dropped[0] = -1;
    end
  endfunction

  task acq_body();
    bit [3:0] code;
    bit [31:0] status;
    real half_period;
    int causes[$];

    acq.start_capture(4, code);
    if (code != CMD_OK) jsh_check::fail($sformatf("capture refused with %0d", code));
    clear_irq(IRQ_ACQ_ERROR);
    #(400us);

    case (kind)
      "stall": begin
        // Longer than the 204 us that the buffer absorbs at 20 MS/s
        env.mem.write_hold = 1;
        #(300us);
        env.mem.write_hold = 0;
        causes = '{1};
      end
      "write_error": begin
        env.mem.error_id = int'(AXI_ID_CAPTURE);
        causes = '{4};
      end
      "overrun": begin
        half_period = env.adc_vif[0].half_period;
        env.adc_vif[0].half_period = 1.0;
        #(2us);
        env.adc_vif[0].half_period = half_period;
        // Let the backlog of the burst drain, so the generation read below is final
        #(20us);
        // The first overrun starts a break, and the generation steps before the
        // tap delivers the sample after the gap
        causes = '{3};
      end
      "adc_reset": begin
        adc_reset_with_offers();
        causes = '{3};
      end
      default: jsh_check::fail($sformatf("unknown abort kind %s", kind));
    endcase

    expect_abort(causes, kind);
    env.mem.error_id = -1;

    if (kind == "overrun") begin
      env.bus.read_ok(env.input_reg(0, REG_IN_STATUS), status);
      env.model.bands[0].tbgen = status[15:8];
      env.bus.write_ok(env.input_reg(0, REG_IN_STATUS), 1);
    end

    // A new capture after the abort completes and is searched
    slot_mask = occupied_slots();
    capture_ok(2);
    search_ok();
  endtask

  // ADC reset of band 0 with samples offered through it and in the first cycle after it
  task adc_reset_with_offers();
    longint unsigned index;
    longint unsigned flushed;
    bit [31:0] status;
    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].rst_n <= 0;
    env.adc[0].enable = 0;
    repeat (40) begin
      @(negedge env.adc_vif[0].clk);
      env.adc_vif[0].valid = 1;
      env.adc_vif[0].data_i = 4'($urandom());
      env.adc_vif[0].data_q = 4'($urandom());
    end
    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].rst_n <= 1;
    @(negedge env.adc_vif[0].clk);
    env.adc_vif[0].valid = 1;
    @(posedge env.adc_vif[0].clk);
    #(3us);
    index_now(0, index);
    flushed = env.monitor[0].count - index;
    if (flushed > 16) jsh_check::fail($sformatf("%0d samples lost across the ADC reset", flushed));
    repeat (flushed) void'(env.model.bands[0].samples.pop_back());
    env.monitor[0].count = index;
    env.bus.read_ok(env.input_reg(0, REG_IN_STATUS), status);
    env.model.bands[0].tbgen = status[15:8];
    env.adc[0].enable = 1;
  endtask
endclass

// Error responses during a search: on the readback the beats are used as they came and the search
// ends aborted with cause 2, on a result write it ends at once with cause 1
class jsh_test_acq_search_error extends jsh_acq_test;
  bit on_result;
  bit [1:0] result_resp = 2'b10;

  function new(string name, bit on_result);
    super.new(name);
    this.on_result = on_result;
  endfunction

  function void setup();
    slot_mask = occupied_slots();
  endfunction

  task acq_body();
    bit [3:0] code;
    int state;
    int cause;
    int first_slot;
    int error_slot;
    bit [AXI_ADDR_W-1:0] addr;

    capture_ok(2);
    acq.slot_mask = slot_mask;
    acq.nc_blocks = nc_blocks;
    acq.alpha = alpha;
    acq.truth_cn0 = truth_cn0;
    first_slot = -1;
    error_slot = -1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (!slot_mask[i]) continue;
      if (first_slot < 0) first_slot = i;
      else if (error_slot < 0) error_slot = i;
    end
    if (on_result) begin
      env.mem.error_id = int'(AXI_ID_ACQ_RESULT);
      env.mem.error_resp = result_resp;
    end else begin
      env.mem.read_error_low = acq.snapshot_addr + 40'h800;
      env.mem.read_error_high = acq.snapshot_addr + 40'h8FF;
    end
    acq.start_search(code);
    if (code != CMD_OK) jsh_check::fail($sformatf("search refused with %0d", code));
    acq.wait_search(state, cause);
    env.mem.error_id = -1;
    env.mem.read_error_low = '1;
    env.mem.read_error_high = '0;
    $display("search ended in state %0d with cause %0d, %0d read errors given", state, cause,
             env.mem.read_errors);
    expect_irq(IRQ_ACQ_ERROR, 1, "search error");
    if (state != 3 || cause != (on_result ? 1 : 2))
      jsh_check::fail($sformatf("search ended in state %0d with cause %0d", state, cause));

    if (!on_result) begin
      // Every slot read the error beats as they came, so every record still matches
      if (env.mem.read_errors == 0) jsh_check::fail("no read error was given");
      acq.check_results();
      acq.check_truth();
    end else begin
      // The first record's burst got the error, and no later record was sent. The memory
      // keeps the data of a burst it answers with an error.
      acq.run_model();
      if (!env.mem.bursts_by_id.exists(int'(AXI_ID_ACQ_RESULT)) ||
          env.mem.bursts_by_id[int'(AXI_ID_ACQ_RESULT)] != 1)
        jsh_check::fail("not exactly one result burst before the search ended");
      for (int w = 0; w < 8; w++) begin
        jsh_check::expect_equal(env.mem.read_word(acq.result_addr + 64 * first_slot + 8 * w),
                                acq.model.records[first_slot][w],
                                $sformatf("errored record of slot %0d word %0d", first_slot, w));
        addr = acq.result_addr + 64 * error_slot + 8 * w;
        if (env.mem.words.exists(addr[AXI_ADDR_W-1:3]))
          jsh_check::fail($sformatf("record of slot %0d written after the error", error_slot));
      end
    end
  endtask
endclass

// Two satellites sharing a slot: 50 dB-Hz between two rows and 39 dB-Hz, both reported
class jsh_test_acq_antipodal extends jsh_test_acq_search;
  function new(string name = "acq_antipodal");
    super.new(name, "acq_antipodal.scn", 20.0e6, 10, 10, 966, 39.0);
  endfunction

  function void setup();
    slot_mask = occupied_slots();
  endfunction
endclass

// A rate word that does not match the snapshot's kHz is refused, and the right one then searches
class jsh_test_acq_rate_mismatch extends jsh_test_acq_search;
  function new(string name = "acq_rate_mismatch");
    super.new(name, "acq_slots.scn", 20.0e6, 2, 2, 2644, 45.0);
  endfunction

  task expect_rate(bit [31:0] rate, bit [3:0] want, string what);
    bit [3:0] code;
    acq.slot_mask = slot_mask;
    acq.nc_blocks = nc_blocks;
    acq.rate = rate;
    acq.start_search(code);
    if (code != want) jsh_check::fail($sformatf("%s: result %0d, expected %0d", what, code, want));
    env.bus.write_ok(REG_IRQ_ENABLE, '1);
  endtask

  task acq_body();
    bit [31:0] right;
    right = jsh_acq_agent::rate_word(cfg.bands[0].rate_hz);
    capture_ok(capture_ms);
    expect_rate(jsh_acq_agent::rate_word(16.368e6), CMD_RATE_MISMATCH, "rate word of 16.368 MS/s");
    expect_rate(right + 32'd28000, CMD_RATE_MISMATCH, "rate word 1.3e-4 high");
    expect_rate(right - 32'd28000, CMD_RATE_MISMATCH, "rate word 1.3e-4 low");
    expect_irq(IRQ_CMD_REFUSED, 1, "rate refusal");
    search_ok();
  endtask
endclass

// Capture and search while every channel tracks, records still bit-exact
class jsh_test_acq_tracking extends jsh_acq_test;
  function new(string name = "acq_tracking");
    super.new(name);
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    if (NUM_BANDS == 2) cfg.bands[1].used = 1;
    cfg.watchdog_cycles = 12_000_000;
    truth_cn0 = 46.0;
  endfunction

  function void setup();
    plan_channels(NUM_CHANNELS);
    slot_mask = 14'b00_0011_0000_1100;
  endfunction

  task acq_body();
    start_tracking();
    run_ms(0.5);
    capture_ok(2);
    search_ok();
    run_ms(0.5);
  endtask
endclass

// Core reset in mid-capture and in mid-search, with a register access in the first cycle after
class jsh_test_acq_reset_core extends jsh_acq_test;
  function new(string name = "acq_reset_core");
    super.new(name);
  endfunction

  function void setup();
    slot_mask = occupied_slots();
  endfunction

  task core_reset();
    jsh_ref_model discard;
    bit [31:0] value;
    bit [1:0] resp;
    discard = new();
    foreach (env.monitor[b]) env.monitor[b].model = discard;
    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 0;
    env.mem.reset();
    repeat (30) @(posedge env.core_vif.clk);
    foreach (env.adc[b]) env.adc[b].enable = 0;
    #(200ns);
    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 1;
    env.bus.read(WIN_ACQ + REG_ACQ_STATUS, value, resp);
    if (resp != 2'b00 || value != 0)
      jsh_check::fail($sformatf("first ACQ_STATUS read after the reset: 0x%08h, response %0d",
                                value, resp));
    #(2000ns);
    env.model = new();
    env.bus.model = env.model;
    foreach (env.monitor[b]) begin
      env.monitor[b].model = env.model;
      env.monitor[b].count = 0;
    end
    record_check.restart();
    env.configure();
    acq.release_memory();
    foreach (env.adc[b]) env.adc[b].enable = cfg.bands[b].used;
    #(20us);
    expect_search_refused("core reset");
  endtask

  task acq_body();
    bit [3:0] code;
    int state;
    int cause;

    acq.start_capture(4, code);
    #(1500us);
    core_reset();

    capture_ok(2);
    acq.slot_mask = slot_mask;
    acq.nc_blocks = nc_blocks;
    acq.start_search(code);
    if (code != CMD_OK) jsh_check::fail($sformatf("search refused with %0d", code));
    #(100us);
    core_reset();

    capture_ok(2);
    search_ok();
  endtask
endclass

// ADC reset in mid-search: the search reads memory only and ends bit-exact
class jsh_test_acq_reset_adc extends jsh_test_acq_abort;
  function new(string name = "acq_reset_adc");
    super.new(name, "adc_reset");
  endfunction

  task acq_body();
    bit [3:0] code;
    int state;
    int cause;
    slot_mask = occupied_slots();
    capture_ok(2);
    acq.slot_mask = slot_mask;
    acq.nc_blocks = nc_blocks;
    acq.alpha = alpha;
    acq.truth_cn0 = truth_cn0;
    acq.start_search(code);
    if (code != CMD_OK) jsh_check::fail($sformatf("search refused with %0d", code));
    #(50us);
    adc_reset_with_offers();
    acq.wait_search(state, cause);
    if (state != 2 || cause != 0)
      jsh_check::fail($sformatf("search ended in state %0d with cause %0d", state, cause));
    acq.check_results();
    acq.check_truth();
  endtask
endclass

function automatic jsh_test jsh_make_acq_test(string name);
  jsh_test_acq_search search;
  case (name)
    "acq_slots": search = new(name, "acq_slots.scn", 20.0e6, 4, 4, 1641, 44.0);
    "acq_1ms": search = new(name, "acq_slots.scn", 20.0e6, 1, 1, 4500, 48.0);
    "acq_20ms": search = new(name, "acq_antipodal.scn", 20.0e6, 20, 20, 700, 39.0);
    "acq_strong": search = new(name, "acq_strong.scn", 20.0e6, 20, 20, 700, 39.0);
    "acq_rate_8": search = new(name, "acq_slots.scn", 8.0e6, 2, 2, 2644, 45.0);
    "acq_rate_16368": search = new(name, "acq_slots.scn", 16.368e6, 2, 2, 2644, 45.0);
    "acq_rate_40": begin
      search = new(name, "acq_slots.scn", 40.0e6, 2, 2, 2644, 45.0);
      search.read_latency = 250;
      search.read_valid_pct = 80;
    end
    "acq_wide": search = new(name, "acq_wide.scn", 20.0e6, 2, 2, 2917, 45.0, 80);
    "acq_read_error": begin
      jsh_test_acq_search_error test = new(name, 0);
      return test;
    end
    "acq_result_error": begin
      jsh_test_acq_search_error test = new(name, 1);
      return test;
    end
    "acq_rate_mismatch": begin
      jsh_test_acq_rate_mismatch test = new();
      return test;
    end
    "acq_antipodal": begin
      jsh_test_acq_antipodal test = new();
      return test;
    end
    "acq_throughput": begin
      jsh_test_acq_throughput test = new();
      return test;
    end
    "acq_clipped": begin
      jsh_test_acq_clipped test = new();
      return test;
    end
    "acq_tracking": begin
      jsh_test_acq_tracking test = new();
      return test;
    end
    "acq_reset_core": begin
      jsh_test_acq_reset_core test = new();
      return test;
    end
    "acq_reset_adc": begin
      jsh_test_acq_reset_adc test = new();
      return test;
    end
    "acq_abort_stall", "acq_abort_write_error", "acq_abort_overrun", "acq_abort_adc_reset": begin
      jsh_test_acq_abort test = new(name, name.substr(10, name.len() - 1));
      return test;
    end
    default: return null;
  endcase
  return search;
endfunction
