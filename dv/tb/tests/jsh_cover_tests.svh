// Directed tests for command edges, input drops, acquisition corners and notch corners

// Commands at the edges of the writer window, accepted and refused, an update refused with
// BUSY and a start that the lag guard stops with OVERRUN. Polling stays off while commands
// are judged, because every IN_INDEX_LO read moves the writer block the bins are judged against.
// W is taken from IN_INDEX less the blanker's line, and every edge is placed against that block.
class jsh_test_cmd_edges extends jsh_error_test;
  localparam int BAND = 0;

  function longint unsigned writer_of(longint unsigned index);
    return (index - BLANK_DELAY) / BLOCK_SAMPLES;
  endfunction

  function longint unsigned place_of(longint unsigned index);
    return (index - BLANK_DELAY) % BLOCK_SAMPLES;
  endfunction

  function new(string name = "cmd_edges");
    super.new(name);
  endfunction

  function void setup();
    cfg.watchdog_cycles = 8_000_000;
  endfunction

  task stage_update(longint unsigned block);
    env.stage_block(block);
    env.bus.write_ok(sched_reg(REG_CMD_DOPPLER), 32'h0000_1000);
    env.bus.write_ok(sched_reg(REG_CMD_CODE_CORR), 32'h0000_0040);
  endtask

  // Wait on the ADC side only, so no register read moves the writer block of the bins
  task wait_writer_past(longint unsigned block);
    while (env.monitor[BAND].count < (block + 1) * BLOCK_SAMPLES + BLANK_DELAY + 64) #(500ns);
    #(1us);
  endtask

  // The host reads W, stages a block relative to it, and sends the command only once the
  // writer has passed the staged block
  task refused_after_writer(bit [3:0] op, int ch, longint offset, longint unsigned wait_block,
                            int code, string what);
    longint unsigned writer;
    longint unsigned index;
    longint unsigned index_after;
    bit [31:0] result;
    settled_writer(BAND, writer, index, BLANK_DELAY);
    if (op == OP_UPDATE) stage_update(writer + offset);
    else env.stage_block(writer + offset);
    wait_writer_past(writer + wait_block - 1);
    env.command(op, ch, result);
    check_result(result, op, ch, code, $sformatf(
                 "%s (W %0d, block %0d)", what, writer, writer + offset));
    index_now(BAND, index_after);
    if (writer_of(index_after) < writer + wait_block)
      jsh_check::fail($sformatf(
                      "%s: writer at %0d, not past block %0d",
                      what,
                      writer_of(index_after),
                      writer + wait_block - 1
                      ));
  endtask

  // A command judged in the block the host read, with the index settled well inside it
  task judged_now(bit [3:0] op, int ch, longint offset, int code, string what);
    longint unsigned writer;
    longint unsigned index;
    longint unsigned index_after;
    bit [31:0] result;
    settled_writer(BAND, writer, index, BLANK_DELAY);
    if (op == OP_UPDATE) stage_update(writer + offset);
    else env.stage_block(writer + offset);
    env.command(op, ch, result);
    index_now(BAND, index_after);
    check_result(result, op, ch, code, $sformatf(
                 "%s (W %0d, block %0d)", what, writer, writer + offset));
    if (writer_of(index_after) != writer)
      jsh_check::fail($sformatf(
                      "%s: the writer moved from %0d to %0d during the command",
                      what,
                      writer,
                      writer_of(index_after)
                      ));
  endtask

  task expect_state(int ch, int state, int reason, string what);
    bit [31:0] value;
    env.bus.read_ok(chan_reg(ch, REG_CH_STATE), value);
    if (value[1:0] != 2'(state) || value[7:4] != 4'(reason))
      jsh_check::fail(
          $sformatf("%s: CH_STATE 0x%08h, expected state %0d reason %0d", what, value, state, reason
          ));
  endtask

  // Channel 3 starts 14 blocks back late in a block, so the lane is still catching up when the
  // writer passes the block of its update. A second update then finds that update pending.
  task update_busy();
    longint unsigned index;
    longint unsigned writer;
    bit [31:0] result;
    do begin
      index_now(BAND, index);
    end while (place_of(index) < 140 || place_of(index) > 170);
    writer = writer_of(index);
    stage_cfg(BAND, 4, MODE_OPEN);
    env.stage_block(writer - 14);
    expect_command(OP_START, 3, CMD_OK, "start of channel 3 at W - 14");
    stage_update(writer);
    expect_command(OP_UPDATE, 3, CMD_OK, "update of channel 3 at W");
    stage_update(writer + 20);
    do begin
      index_now(BAND, index);
    end while (index < (writer + 1) * BLOCK_SAMPLES + BLANK_DELAY + 8);
    expect_command(OP_UPDATE, 3, CMD_BUSY, "update while the last one waits for its lane");
    run_ms(0.1);
    judged_now(OP_UPDATE, 3, 3, CMD_OK, "update once the lane took the last one");
  endtask

  // A start at W - 14 whose first pick comes after the writer moved on. The lead before the
  // block edge shrinks after a start that ran and grows after one judged late.
  task overrun_stop();
    longint unsigned index;
    longint unsigned writer;
    bit [31:0] result;
    bit [31:0] value;
    bit [31:0] block_lo;
    int lead = 2;
    int ch;
    for (int attempt = 0; attempt < 24; attempt++) begin
      ch = 4 + attempt % 8;
      clear_irq(IRQ_CH_ERROR_STOP);
      do begin
        index_now(BAND, index);
      end while (place_of(index) > 100);
      writer = writer_of(index);
      stage_cfg(BAND, 5, MODE_OPEN);
      env.stage_block(writer - 14);
      do begin
        index_now(BAND, index);
      end while (longint'(index) < longint'(writer + 1) * BLOCK_SAMPLES + BLANK_DELAY - lead);
      env.command(OP_START, ch, result);
      if (result[3:0] == CMD_START_LATE) begin
        lead++;
        continue;
      end
      check_result(result, OP_START, ch, CMD_OK, "start at W - 14 next to the block edge");
      #(20us);
      env.bus.read_ok(chan_reg(ch, REG_CH_STATE), value);
      if (value[1:0] == CH_IDLE) begin
        if (value[7:4] != STOP_OVERRUN)
          jsh_check::fail($sformatf(
                          "channel %0d stopped with reason %0d, expected OVERRUN", ch, value[7:4]));
        env.bus.read_ok(chan_reg(ch, REG_CH_BLOCK_LO), block_lo);
        if (longint'(block_lo) != writer - 14)
          jsh_check::fail(
              $sformatf(
              "OVERRUN stop of channel %0d at block %0d, started at %0d", ch, block_lo, writer - 14
              ));
        env.model.channels[ch].stop_at(longint'(block_lo), STOP_OVERRUN);
        expect_irq(IRQ_CH_ERROR_STOP, 1, "OVERRUN stop");
        $display("OVERRUN stop of channel %0d with the start %0d samples before the block edge",
                 ch, lead);
        return;
      end
      index_now(BAND, index);
      stop_at(ch, writer_of(index) + 1);
      wait_idle(ch);
      lead--;
    end
    jsh_check::fail("no start at W - 14 was stopped by the lag guard");
  endtask

  task scenario_body();
    bit [31:0] refusal_before;
    load_profile();
    start_checked_polling();
    run_ms(0.5);
    pause_polling();

    // Accepted at the edges
    stage_cfg(BAND, 1, MODE_OPEN);
    judged_now(OP_START, 0, -14, CMD_OK, "start 14 blocks below W");
    stage_cfg(BAND, 2, MODE_OPEN);
    judged_now(OP_START, 1, -6, CMD_OK, "start 6 blocks below W");
    stage_cfg(BAND, 3, MODE_OPEN);
    judged_now(OP_START, 2, 0, CMD_OK, "start at W");
    judged_now(OP_STOP, 2, 0, CMD_OK, "stop at W");
    wait_idle(2);
    expect_state(0, CH_ACTIVE, STOP_NONE, "channel 0 after its start at W - 14");

    // Refused once the writer has passed the staged block
    stage_cfg(BAND, 3, MODE_OPEN);
    refused_after_writer(OP_START, 2, -14, 1, CMD_START_LATE, "start at W - 14, sent at W + 1");
    refused_after_writer(OP_START, 2, -5, 10, CMD_START_LATE, "start at W - 5, sent at W + 10");
    refused_after_writer(OP_START, 2, 1, 16, CMD_START_LATE, "start at W + 1, sent at W + 16");
    refused_after_writer(OP_STOP, 1, 0, 1, CMD_STOP_LATE, "stop at W, sent at W + 1");
    refused_after_writer(OP_STOP, 1, 2, 3, CMD_STOP_LATE, "stop at W + 2, sent at W + 3");
    refused_after_writer(OP_UPDATE, 1, 0, 1, CMD_UPDATE_LATE, "update at W, sent at W + 1");
    refused_after_writer(OP_UPDATE, 1, 1, 2, CMD_UPDATE_LATE, "update at W + 1, sent at W + 2");

    // A stop of an idle channel answers OKAY on the bus, so REFUSAL keeps its value
    env.bus.read_ok(REG_REFUSAL, refusal_before);
    judged_now(OP_STOP, 12, 4, CMD_NOT_ACTIVE, "stop of an idle channel");
    expect_reg(REG_REFUSAL, refusal_before, "REFUSAL after a command refused with NOT_ACTIVE");

    update_busy();
    overrun_stop();

    start_checked_polling();
    run_ms(0.5);
  endtask
endclass

// A capture aborted by the host: the snapshot holds whole bursts of the samples taken, and an
// abort with no capture is refused with NOT_ACTIVE before and after
class jsh_test_acq_host_abort extends jsh_acq_test;
  function new(string name = "acq_host_abort");
    super.new(name);
  endfunction

  function void setup();
    slot_mask = occupied_slots();
  endfunction

  // Written beats form whole 16-beat bursts from the start of the snapshot, each complete
  // within the samples taken and as the model lays it out. A flag beat is complete only with
  // the last sample of its group.
  task check_partial_snapshot(longint unsigned taken);
    byte unsigned codes[$];
    bit flagged[$];
    bit [AXI_ADDR_W-1:0] addr;
    longint unsigned needed;
    longint unsigned written = 0;
    for (longint m = 0; m < taken; m++) begin
      codes.push_back(env.model.bands[0].notched_sample(acq.start + m));
      flagged.push_back(env.model.bands[0].blanked_at(acq.start + m));
    end
    for (longint w = 0; w < jsh_acq_front_model::snapshot_beats(acq.length); w++) begin
      addr = acq.snapshot_addr + 8 * w;
      if (!env.mem.words.exists(addr[AXI_ADDR_W-1:3])) continue;
      if (w != written)
        jsh_check::fail($sformatf("snapshot beat %0d written after a gap at beat %0d", w, written));
      written++;
      needed = 64 * (w / 9) + ((w % 9 == 8) ? 64 : 8 * (w % 9 + 1));
      if (needed > taken) begin
        jsh_check::fail($sformatf("snapshot beat %0d written with only %0d samples taken", w, taken
                        ));
        continue;
      end
      jsh_check::expect_equal(env.mem.read_word(addr),
                              jsh_acq_front_model::snapshot_beat(codes, flagged, w),
                              $sformatf("snapshot beat %0d", w));
    end
    $display("host abort: %0d samples taken, %0d beats written", taken, written);
    if (written == 0 || written % 16 != 0)
      jsh_check::fail($sformatf("%0d beats written, not one or more whole bursts", written));
  endtask

  task acq_body();
    bit [ 3:0] code;
    bit [31:0] value;
    bit [31:0] taken;

    acq.expect_refused(3, CMD_NOT_ACTIVE, "capture abort with no capture");
    acq.start_capture(4, code);
    if (code != CMD_OK) jsh_check::fail($sformatf("capture refused with %0d", code));
    clear_irq(IRQ_ACQ_ERROR);
    #(400us);
    acq.status(value);
    if (value[1:0] != 1) jsh_check::fail($sformatf("ACQ_STATUS 0x%08h before the abort", value));
    acq.command(3, code);
    if (code != CMD_OK) jsh_check::fail($sformatf("capture abort refused with %0d", code));
    expect_abort('{5}, "host abort");

    // Nothing is taken after the abort
    env.bus.read_ok(WIN_ACQ + REG_ACQ_CAP_COUNT, taken);
    #(50us);
    expect_reg(WIN_ACQ + REG_ACQ_CAP_COUNT, taken, "ACQ_CAP_COUNT after the abort");
    if (taken == 0 || taken >= acq.length)
      jsh_check::fail($sformatf(
                      "%0d samples taken by a capture of %0d aborted halfway", taken, acq.length));
    check_partial_snapshot(longint'(taken));
    acq.expect_refused(3, CMD_NOT_ACTIVE, "capture abort after the abort");

    capture_ok(2);
    search_ok();
  endtask
endclass

// DECERR on a capture burst aborts the capture with cause 4, and on a result burst it ends the
// search with cause 1
class jsh_test_acq_decerr extends jsh_test_acq_search_error;
  function new(string name = "acq_decerr");
    super.new(name, 1);
    result_resp = 2'b11;
  endfunction

  task acq_body();
    bit [3:0] code;
    acq.start_capture(2, code);
    if (code != CMD_OK) jsh_check::fail($sformatf("capture refused with %0d", code));
    clear_irq(IRQ_ACQ_ERROR);
    env.mem.error_id   = int'(AXI_ID_CAPTURE);
    env.mem.error_resp = 2'b11;
    expect_abort('{4}, "capture answered DECERR");
    env.mem.error_id = -1;
    super.acq_body();
  endtask
endclass

// Two short overruns about 50 us apart. The first steps the generation before the capture
// command, and the second falls inside the same break while the capture runs, so only the gap
// aborts it.
class jsh_test_acq_gap extends jsh_acq_test;
  function new(string name = "acq_gap");
    super.new(name);
  endfunction

  function void setup();
    slot_mask = occupied_slots();
    expect_overrun[0] = 0;
    expect_dropped[0] = -1;
  endfunction

  task hold(int cycles);
    @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].hold_fifo = 1;
    repeat (cycles) @(posedge env.adc_vif[0].clk);
    env.adc_vif[0].hold_fifo = 0;
  endtask

  task acq_body();
    bit [ 3:0] code;
    bit [31:0] status;
    bit [ 7:0] generation;

    generation = env.model.bands[0].tbgen;
    hold(20);
    #(3us);
    env.bus.read_ok(env.input_reg(0, REG_IN_STATUS), status);
    if (status[15:8] != generation + 8'd1)
      jsh_check::fail(
          $sformatf(
          "generation %0d after the first overrun, expected %0d", status[15:8], generation + 8'd1));
    env.model.bands[0].tbgen = status[15:8];

    acq.start_capture(4, code, 10.0);
    if (code != CMD_OK) jsh_check::fail($sformatf("capture refused with %0d", code));
    clear_irq(IRQ_ACQ_ERROR);
    #(40us);
    hold(20);
    expect_abort('{2}, "overrun inside the break");
    expect_reg(env.input_reg(0, REG_IN_STATUS), {16'b0, status[15:8], 8'b1},
               "IN_STATUS after the second overrun", 32'hFF01);
    env.bus.write_ok(env.input_reg(0, REG_IN_STATUS), 1);

    capture_ok(2);
    search_ok();
  endtask
endclass

// Three satellites in one slot, all three in its record, with ACQ_STATUS read while the search
// runs and IRQ_STATUS after it
class jsh_test_acq_three extends jsh_test_acq_search;
  localparam int SLOT_INDEX = 10;

  function new(string name = "acq_three");
    super.new(name, "acq_three.scn", 20.0e6, 4, 4, 1641, 44.0);
  endfunction

  task acq_body();
    bit [3:0] code;
    bit [31:0] value;
    int state;
    int cause;
    int entries;

    capture_ok(capture_ms);
    configure_search();
    acq.start_search(code);
    if (code != CMD_OK) jsh_check::fail($sformatf("search refused with %0d", code));
    acq.status(value);
    if (value[9:8] != 1)
      jsh_check::fail($sformatf("ACQ_STATUS 0x%08h right after the search command", value));
    acq.wait_search(state, cause);
    if (state != 2 || cause != 0)
      jsh_check::fail($sformatf("search ended in state %0d with cause %0d", state, cause));
    irq_status(value);
    if (!value[IRQ_ACQ_DONE] || value[IRQ_ACQ_ERROR])
      jsh_check::fail($sformatf("IRQ_STATUS 0x%08h after the search", value));
    acq.check_results();
    acq.check_truth();
    check_clipped();

    entries = int'(env.mem.read_word(acq.result_addr + 64 * SLOT_INDEX + 8) >> 48) & 7;
    $display("slot index %0d: %0d entries", SLOT_INDEX, entries);
    if (entries != 3)
      jsh_check::fail($sformatf("slot index %0d has %0d entries, expected 3", SLOT_INDEX, entries));
  endtask
endclass

// One dropped sample, then a drop count that saturates while the FIFO is held for more than
// 65,535 ADC cycles. No channel runs, so only the input registers and the TIC-free ring matter.
class jsh_test_input_drops extends jsh_error_test;
  localparam int BAND = 0;
  localparam int SATURATED = 65535;
  localparam int LONG_HOLD = 66000;

  function new(string name = "input_drops");
    super.new(name);
  endfunction

  function void setup();
    cfg.watchdog_cycles  = 8_000_000;
    expect_overrun[BAND] = 0;
    expect_dropped[BAND] = 1 + SATURATED;
  endfunction

  task hold(int cycles);
    @(posedge env.adc_vif[BAND].clk);
    env.adc_vif[BAND].hold_fifo = 1;
    repeat (cycles) @(posedge env.adc_vif[BAND].clk);
    env.adc_vif[BAND].hold_fifo = 0;
    #(3us);
  endtask

  // Index with no sample on its way through the FIFO
  task quiet_index(output longint unsigned index);
    env.adc[BAND].enable = 0;
    #(2us);
    index_now(BAND, index);
    env.adc[BAND].enable = 1;
  endtask

  task read_dropped(output longint unsigned dropped);
    bit [31:0] value;
    env.bus.read_ok(env.input_reg(BAND, REG_IN_DROPPED), value);
    dropped = longint'(value);
  endtask

  // Overrun flag and generation after a report, then the flag cleared
  task expect_break(bit [7:0] generation, string what);
    bit [31:0] status;
    env.bus.read_ok(env.input_reg(BAND, REG_IN_STATUS), status);
    if (!status[0]) jsh_check::fail($sformatf("%s: overrun flag not set", what));
    if (status[15:8] != generation)
      jsh_check::fail($sformatf("%s: generation %0d, expected %0d", what, status[15:8], generation
                      ));
    env.model.bands[BAND].tbgen = generation;
    expect_irq(IRQ_TIMEBASE_B0 + BAND, 1, what);
    clear_irq(IRQ_TIMEBASE_B0 + BAND);
    env.bus.write_ok(env.input_reg(BAND, REG_IN_STATUS), 1);
  endtask

  task scenario_body();
    longint unsigned dropped;
    longint unsigned index;
    longint unsigned first_sample;
    longint unsigned short_by;
    bit [7:0] generation;
    int cycles;
    int free_slots;

    run_ms(0.3);
    generation = env.model.bands[BAND].tbgen;

    // The shortest hold that drops a sample drops exactly one
    cycles = 2;
    forever begin
      hold(cycles);
      read_dropped(dropped);
      if (dropped != 0 || cycles > 64) break;
      cycles++;
    end
    free_slots = cycles - 1;
    $display("first drop after a hold of %0d ADC cycles", cycles);
    jsh_check::expect_equal(dropped, 1, "IN_DROPPED after the shortest dropping hold");
    quiet_index(index);
    jsh_check::expect_equal(index, env.monitor[BAND].count, "index after one dropped sample");
    expect_break(generation + 8'd1, "one dropped sample");

    // More than a ring of clean samples, so the next report starts a new break
    run_ms(0.3);
    first_sample = env.monitor[BAND].count;
    hold(LONG_HOLD);
    read_dropped(dropped);
    jsh_check::expect_equal(dropped, 1 + SATURATED, "IN_DROPPED after the saturated report");

    // The index moves by the saturated count only, so it falls short by the drops above it
    quiet_index(index);
    short_by = env.monitor[BAND].count - index;
    $display("saturated report: index short by %0d samples", short_by);
    if (short_by + 1 < LONG_HOLD - free_slots - SATURATED ||
        short_by > LONG_HOLD - free_slots - SATURATED + 1)
      jsh_check::fail($sformatf(
                      "index short by %0d, expected %0d from the hold",
                      short_by,
                      LONG_HOLD - free_slots - SATURATED
                      ));
    expect_break(generation + 8'd2, "saturated drop report");

    // The model follows the design's index from here, and the samples it drops were dropped ones
    repeat (short_by) env.model.bands[BAND].samples.delete(first_sample + free_slots + 1);
    env.monitor[BAND].count -= short_by;
    run_ms(0.2);
  endtask
endclass

// Both sections detect their tones and let go once the tones stop, then a commit that puts
// section 0 in fixed mode lands on the first sample after an ADC reset
class jsh_test_notch_corners extends jsh_notch_test;
  function new(string name = "notch_corners");
    super.new(name);
  endfunction

  function void setup();
    setup_tracking(0);
  endfunction

  function void expect_detect(bit want, string what);
    foreach (env.model.bands[band].notch.sections[s]) begin
      if (env.model.bands[band].notch.sections[s].detect != want)
        jsh_check::fail($sformatf("%s: section %0d detect is %0b in the model", what, s, !want));
    end
  endfunction

  task commit_at_break();
    longint unsigned index;
    bit [31:0] status;
    bit [1:0] resp;
    bit [7:0] old_gen;
    pause_polling();
    old_gen = env.model.bands[band].tbgen;
    clear_irq(IRQ_TIMEBASE_B0 + band);
    env.adc[band].enable = 0;
    #(4us);
    index_now(band, index);
    if (index != env.monitor[band].count)
      jsh_check::fail("samples left in the FIFO before the reset");

    // The commit names the sample that will follow the break
    host.stage(0, host.ctrl_word(NOTCH_FIXED, 6), host.freq_word(host.slot_hz(1)));
    host.stage(1, host.ctrl_word(NOTCH_OFF), 0);
    host.write_at(index);
    env.bus.write(env.input_reg(band, REG_NOTCH_COMMIT), 32'h1, resp);
    if (resp != 2'b00) jsh_check::fail($sformatf("notch commit at the index answered %0d", resp));

    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 0;
    repeat (20) @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 1;
    #(3us);
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[15:8] != old_gen + 8'd1)
      jsh_check::fail(
          $sformatf("generation %0d after the ADC reset, expected %0d", status[15:8], old_gen + 8'd1
          ));
    env.model.bands[band].tbgen = status[15:8];
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "ADC reset");
    env.adc[band].enable = 1;
    start_checked_polling();
  endtask

  task scenario_body();
    real first_hz;
    real second_hz;
    first_hz  = host.slot_hz(-4) + 281.25e3;
    second_hz = host.slot_hz(3) - 140.0e3;
    env.adc[band].add_tone(first_hz, 15.0);
    env.adc[band].add_tone(second_hz, 15.0);
    load_profile();
    start_checked_polling();
    run_ms(0.5);
    host.stage(0, host.ctrl_word(NOTCH_AUTOMATIC, 5, 3, 10, 200), host.freq_word(first_hz + 400.0e3
               ));
    host.stage(1, host.ctrl_word(NOTCH_AUTOMATIC, 5, 3, 10, 200), host.freq_word(second_hz - 300.0e3
               ));
    host.stage_gain(320);
    host.commit_ahead(2000);
    run_ms(3.0);
    host.check_state("tones under detection");
    expect_detect(1, "tones under detection");

    env.adc[band].remove_tones();
    run_ms(1.0);
    host.check_state("tones stopped");
    expect_detect(0, "tones stopped");
    foreach (env.model.bands[band].notch.sections[s]) begin
      if (env.model.bands[band].notch.sections[s].falls == 0)
        jsh_check::fail($sformatf("section %0d never let go of its tone", s));
    end

    commit_at_break();
    run_ms(1.0);
    host.check_state("fixed section after the break");
    if (env.model.bands[band].notch.commits_with_break != 1)
      jsh_check::fail($sformatf(
                      "%0d commits on the first sample after a break in the model",
                      env.model.bands[band].notch.commits_with_break
                      ));
    host.sample_coverage(name);
  endtask
endclass

// The calibration run of notch_cal with a second commit that lands inside the interval
class jsh_test_notch_cal_commit extends jsh_test_notch_cal;
  function new(string name = "notch_cal_commit");
    super.new(name);
  endfunction

  task scenario_body();
    fork
      begin
        wait (host != null && loopback[0].s0_seen.size() > 0);
        #(50us);
        host.stage(0, jsh_notch_host::ctrl_word(NOTCH_ADAPTIVE, 4, 0, 10), host.freq_word(
                   host.slot_hz(-3) + 500.0e3));
        host.commit_ahead(2000);
      end
    join_none
    super.scenario_body();
    if (env.model.bands[0].notch.commits_in_bypass != 1)
      jsh_check::fail($sformatf(
                      "%0d commits inside the calibration interval in the model",
                      env.model.bands[0].notch.commits_in_bypass
                      ));
  endtask
endclass

function automatic jsh_test jsh_make_cover_test(string name);
  case (name)
    "cmd_edges": begin
      jsh_test_cmd_edges test = new();
      return test;
    end
    "acq_host_abort": begin
      jsh_test_acq_host_abort test = new();
      return test;
    end
    "acq_decerr": begin
      jsh_test_acq_decerr test = new();
      return test;
    end
    "acq_gap": begin
      jsh_test_acq_gap test = new();
      return test;
    end
    "acq_three": begin
      jsh_test_acq_three test = new();
      return test;
    end
    "input_drops": begin
      jsh_test_input_drops test = new();
      return test;
    end
    "notch_corners": begin
      jsh_test_notch_corners test = new();
      return test;
    end
    "notch_cal_commit": begin
      jsh_test_notch_cal_commit test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
