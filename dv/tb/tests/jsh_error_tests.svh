// Error, limit and reset tests

`include "tests/jsh_error_checker.svh"
`include "tests/jsh_error_base.svh"

// Admission at its exact boundary, for starts and for rate and core clock writes
class jsh_test_err_admission extends jsh_error_test;
  longint unsigned rate_khz[NUM_BANDS];
  longint unsigned core_khz = 333000;
  int admitted_on[NUM_BANDS];

  function new(string name = "err_admission");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) cfg.bands[1].used = 1;
    cfg.dump_records = 1;
    cfg.watchdog_cycles = 6_000_000;
  endfunction

  function longint unsigned load(int skip_band = -1, longint unsigned other_rate = 0);
    longint unsigned total = 0;
    foreach (admitted_on[b]) total += admitted_on[b] * ((b == skip_band) ? other_rate : rate_khz[b]);
    return total;
  endfunction

  function bit admits(longint unsigned total, longint unsigned core);
    return 10 * total <= 9 * NUM_LANES * core;
  endfunction

  task expect_load();
    expect_reg(sched_reg(REG_LOAD_KHZ), 32'(load()), "LOAD_KHZ");
  endtask

  task try_start(int ch, int band, longint unsigned block, int slot = 1);
    int code;
    code = admits(load() + rate_khz[band], core_khz) ? CMD_OK : CMD_CONFIG_REJECTED;
    stage_cfg(band, slot, MODE_OPEN);
    env.stage_block(block);
    expect_command(OP_START, ch, code, $sformatf("start of channel %0d at load %0d kHz", ch, load()));
    if (code == CMD_OK) admitted_on[band]++;
  endtask

  task try_rate(int band, longint unsigned khz);
    bit [15:0] addr = sched_reg(REG_BAND_KHZ0 + 16'(4 * band));
    if (admits(load(band, khz), core_khz)) begin
      env.bus.write_ok(addr, 32'(khz));
      rate_khz[band] = khz;
    end else begin
      expect_write_refused(addr, 32'(khz), CMD_CONFIG_REJECTED, $sformatf("BAND_KHZ%0d = %0d", band,
                                                                           khz));
      expect_reg(addr, 32'(rate_khz[band]), "refused BAND_KHZ");
    end
    expect_load();
  endtask

  task try_core(longint unsigned khz);
    if (admits(load(), khz)) begin
      env.bus.write_ok(sched_reg(REG_CORE_KHZ), 32'(khz));
      core_khz = khz;
    end else begin
      expect_write_refused(sched_reg(REG_CORE_KHZ), 32'(khz), CMD_CONFIG_REJECTED, $sformatf(
                           "CORE_KHZ = %0d", khz));
    end
    expect_reg(sched_reg(REG_CORE_KHZ), 32'(core_khz), "CORE_KHZ");
  endtask

  task scenario_body();
    longint unsigned writer;
    longint unsigned limit_khz;
    longint unsigned index;
    int last;
    int band;

    foreach (admitted_on[b]) admitted_on[b] = 0;
    start_tracking();
    run_ms(1.0);
    expect_load();

    // The highest equal band rate at which every channel is admitted
    limit_khz = (9 * NUM_LANES * core_khz) / (10 * NUM_CHANNELS);
    foreach (rate_khz[b]) rate_khz[b] = 20000;
    foreach (rate_khz[b]) try_rate(b, limit_khz);

    env.writer_block(0, writer);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      try_start(c, c % NUM_BANDS, writer + 6, 1 + c % 12);
      expect_load();
    end
    if (admitted_on[0] + admitted_on[NUM_BANDS-1] * (NUM_BANDS - 1) != NUM_CHANNELS)
      jsh_check::fail("not every channel was admitted at the boundary rate");

    // One more kHz on band 0 breaks the rule, and so does a slower core
    try_rate(0, limit_khz + 1);
    try_core((10 * load() + 9 * NUM_LANES - 1) / (9 * NUM_LANES) - 1);
    try_core((10 * load() + 9 * NUM_LANES - 1) / (9 * NUM_LANES));
    try_core(333000);

    // Free one band-0 channel, raise the rate, and the channel no longer fits
    last = NUM_CHANNELS - NUM_BANDS;
    env.writer_block(0, writer);
    stop_at(last, writer + 1);
    wait_idle(last);
    admitted_on[0]--;
    for (int k = 0; k < 100; k++) begin
      bit [31:0] value;
      env.bus.read_ok(sched_reg(REG_LOAD_KHZ), value);
      if (value == 32'(load())) break;
      #(1000ns);
    end
    expect_load();
    try_rate(0, limit_khz + 1);
    env.writer_block(0, writer);
    try_start(last, 0, writer + 4);

    // Argument errors come before admission, and admission before lateness
    clear_irq(IRQ_CMD_REFUSED);
    stage_cfg(0, 14, MODE_OPEN);
    env.stage_block(writer + 4);
    expect_command(OP_START, last, CMD_BAD_ARG, "start on slot index 14 over the limit");
    settled_writer(0, writer, index);
    stage_cfg(0, 1, MODE_OPEN);
    env.stage_block(writer - 30);
    expect_command(OP_START, last, admits(load() + rate_khz[0], core_khz) ? CMD_START_LATE :
                       CMD_CONFIG_REJECTED, "late start over the limit");
    expect_irq(IRQ_CMD_REFUSED, 1, "refused start");
    clear_irq(IRQ_CMD_REFUSED);

    try_rate(0, limit_khz);
    env.writer_block(0, writer);
    try_start(last, 0, writer + 4);
    expect_load();
    run_ms(1.0);
  endtask
endclass

// Every result code, the order of the checks, locked tables and unmapped addresses
class jsh_test_err_cmd_results extends jsh_error_test;
  function new(string name = "err_cmd_results");
    super.new(name);
  endfunction

  function void setup();
    cfg.dump_records = 1;
    cfg.watchdog_cycles = 6_000_000;
  endfunction

  // A command judged against a known writer block, repeated if the block edge got in the way
  task edge_command(bit [3:0] op, int ch, longint offset, int code, string what);
    longint unsigned writer;
    longint unsigned index;
    longint unsigned index_after;
    bit [31:0] result;
    for (int attempt = 0; attempt < 8; attempt++) begin
      settled_writer(0, writer, index);
      env.stage_block(writer + offset);
      env.command(op, ch, result);
      index_now(0, index_after);
      if (index_after / BLOCK_SAMPLES == writer) begin
        check_result(result, op, ch, code, $sformatf("%s (index %0d, W %0d, block %0d)", what,
                                                     index, writer, writer + offset));
        return;
      end
    end
    jsh_check::fail($sformatf("%s: never judged inside one block", what));
  endtask

  task scenario_body();
    longint unsigned writer;
    longint unsigned index;
    bit [31:0] value;
    longint unsigned waiting_start;
    int slot_used = 2;

    load_profile();
    start_checked_polling();
    // Late blocks below need the writer well past block 30
    run_ms(1.0);

    // TIC enable with a base already written
    settled_writer(0, writer, index);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_PERIOD), 20000);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_BASE_LO), 32'((writer - 2) * BLOCK_SAMPLES + 5));
    env.bus.write_ok(env.tic_reg(0, REG_TIC_BASE_HI), 0);
    expect_write_refused(env.tic_reg(0, REG_TIC_CTRL), 1, CMD_START_LATE, "TIC enabled in the past");
    expect_reg(env.tic_reg(0, REG_TIC_CTRL), 0, "refused TIC_CTRL");
    env.enable_tic(0);
    expect_write_refused(env.tic_reg(0, REG_TIC_PERIOD), 30000, CMD_WRITE_LOCKED,
                         "TIC_PERIOD while enabled");
    expect_write_refused(env.tic_reg(0, REG_TIC_BASE_LO), 0, CMD_WRITE_LOCKED,
                         "TIC_BASE_LO while enabled");

    // Channel 0 runs open loop, channel 2 ran open loop, channel 3 waits in closed loop
    env.writer_block(0, writer);
    start_plain(0, 0, slot_used, writer + 4);
    start_plain(2, 0, 5, writer + 4);
    env.writer_block(0, writer);
    stop_at(2, writer + 6);
    wait_idle(2);
    env.writer_block(0, writer);
    waiting_start = writer + 400;
    start_plain(3, 0, 6, waiting_start, MODE_CLOSED, 1);

    // Argument errors, each on an idle channel with a good block
    env.writer_block(0, writer);
    stage_cfg(0, 1, MODE_OPEN);
    env.stage_block(writer + 8);
    expect_command(OP_START, NUM_CHANNELS, CMD_BAD_ARG, "start of an absent channel");
    stage_cfg(0, 14, MODE_OPEN);
    expect_command(OP_START, 5, CMD_BAD_ARG, "slot index 14");
    stage_cfg(0, 15, MODE_OPEN);
    expect_command(OP_START, 5, CMD_BAD_ARG, "slot index 15");
    stage_cfg(0, 1, 3);
    expect_command(OP_START, 5, CMD_BAD_ARG, "mode 3");
    stage_cfg(0, 1, MODE_OPEN, 0, 16'h8000, 0, 511);
    expect_command(OP_START, 5, CMD_BAD_ARG, "chip index 511");
    if (NUM_BANDS == 1) begin
      stage_cfg(1, 1, MODE_OPEN);
      expect_command(OP_START, 5, CMD_BAD_ARG, "start on an absent band");
    end
    stage_cfg(0, 1, MODE_OPEN);
    expect_command(OP_NONE, 5, CMD_BAD_ARG, "op 0");
    expect_command(4'd9, 5, CMD_BAD_ARG, "op 9");
    stage_cfg(0, 14, MODE_OPEN);
    env.stage_block(writer - 40);
    expect_command(OP_START, 5, CMD_BAD_ARG, "bad slot and late block");
    expect_irq(IRQ_CMD_REFUSED, 1, "refused command");
    clear_irq(IRQ_CMD_REFUSED);
    expect_irq(IRQ_CMD_REFUSED, 0, "cleared refusal");
    env.stage_block(writer + 8);
    expect_command(OP_UPDATE, 3, CMD_BAD_ARG, "update of a closed-loop channel");

    // Late starts, stops and updates at their exact boundaries
    stage_cfg(0, 1, MODE_OPEN);
    edge_command(OP_START, 5, -30, CMD_START_LATE, "start 30 blocks back");
    edge_command(OP_START, 0, -14, CMD_BUSY, "start of a running channel at W - 14");
    edge_command(OP_START, 0, -15, CMD_START_LATE, "start of a running channel at W - 15");
    edge_command(OP_STOP, 6, -1, CMD_STOP_LATE, "stop of an idle channel at W - 1");
    edge_command(OP_STOP, 6, 0, CMD_NOT_ACTIVE, "stop of an idle channel at W");
    edge_command(OP_STOP, 0, -5, CMD_STOP_LATE, "stop of a running channel at W - 5");
    env.bus.write_ok(sched_reg(REG_CMD_DOPPLER), 0);
    env.bus.write_ok(sched_reg(REG_CMD_CODE_CORR), 0);
    edge_command(OP_UPDATE, 2, -1, CMD_UPDATE_LATE, "update of an idle open-loop channel at W - 1");
    edge_command(OP_UPDATE, 2, 0, CMD_NOT_ACTIVE, "update of an idle open-loop channel at W");
    edge_command(OP_UPDATE, 0, -3, CMD_UPDATE_LATE, "update of a running channel at W - 3");
    stage_cfg(0, 1, MODE_OPEN);
    edge_command(OP_START, 0, 8, CMD_BUSY, "start of a running channel");
    edge_command(OP_STOP, 6, 8, CMD_NOT_ACTIVE, "stop of an idle channel");

    // Tables in use
    expect_write_refused(env.nco_reg(0, REG_NCO_BASE), 32'h1234_5678, CMD_WRITE_LOCKED, "NCO_BASE");
    expect_write_refused(env.nco_reg(0, REG_NCO_SPACING), 32'h1234_5678, CMD_WRITE_LOCKED,
                         "NCO_SPACING");
    expect_write_refused(env.nco_reg(0, REG_NCO_FIRST_SLOT), 32'h3, CMD_WRITE_LOCKED,
                         "NCO_FIRST_SLOT");
    expect_write_refused(env.nco_reg(0, REG_NCO_CHIP_RATE), 32'h1234_5678, CMD_WRITE_LOCKED,
                         "NCO_CHIP_RATE");
    expect_reg(env.nco_reg(0, REG_NCO_FIRST_SLOT), 32'h19, "refused NCO_FIRST_SLOT");
    expect_write_refused(env.nco_reg(0, REG_NCO_RATIO0 + 16'(4 * slot_used)), 32'h1, CMD_WRITE_LOCKED,
                         "ratio of a slot in use");
    rewrite_ok(env.nco_reg(0, REG_NCO_RATIO0 + 16'(4 * 9)));
    if (NUM_BANDS == 2) rewrite_ok(env.nco_reg(1, REG_NCO_BASE));
    expect_write_refused(WIN_LOOP + LOOP_PROFILE_STRIDE, 32'h0008_1661, CMD_WRITE_LOCKED,
                         "profile of a waiting closed-loop channel");
    rewrite_ok(WIN_LOOP + 2 * LOOP_PROFILE_STRIDE);
    expect_write_refused(WIN_MEAS + REG_RING_BASE_LO, 32'h0000_1000, CMD_WRITE_LOCKED,
                         "RING_BASE_LO while writing");
    expect_write_refused(WIN_MEAS + REG_RING_SIZE, 32'h1000, CMD_WRITE_LOCKED, "RING_SIZE while writing");
    stop_at(3, waiting_start);

    // Addresses outside the map, and registers of bands and channels the build lacks
    expect_slverr(16'h0018, "host window gap");
    expect_slverr(16'h0C00, "between the NCO and scheduler windows");
    expect_slverr(sched_reg(16'h0028), "scheduler window gap");
    expect_slverr(env.nco_reg(0, 16'h0018), "NCO window gap");
    expect_slverr(env.nco_reg(0, REG_NCO_RATIO0 + 16'(4 * NUM_SLOTS)), "ratio of slot index 14");
    expect_slverr(env.nco_reg(0, 16'h0180), "NCO window end");
    expect_slverr(env.input_reg(0, 16'h0004), "input window gap");
    expect_slverr(WIN_MEAS + 16'h0024, "measurement window gap");
    expect_slverr(WIN_LOOP + 16'h011C, "loop window gap");
    expect_slverr(WIN_MTM + 16'h0018, "meander window gap");
    expect_slverr(WIN_ACQ + 16'h0044, "acquisition window gap");
    expect_slverr(WIN_CAL + 16'h0004, "calibration window");
    expect_slverr(WIN_END, "end of the map");
    expect_slverr(16'hFFFC, "top of the address space");
    expect_slverr(chan_reg(NUM_CHANNELS, REG_CH_STATE), "absent channel");
    expect_slverr(WIN_LOOP + REG_LOOP_CH0 + 16'(NUM_CHANNELS) * LOOP_CH_STRIDE, "absent loop channel");
    if (NUM_BANDS == 1) begin
      expect_slverr(env.input_reg(1, REG_IN_CTRL), "absent input band");
      expect_slverr(env.nco_reg(1, REG_NCO_BASE), "absent NCO band");
      expect_slverr(env.tic_reg(1, REG_TIC_PERIOD), "absent TIC band");
      expect_slverr(sched_reg(REG_BAND_KHZ1), "absent band rate");
    end

    env.bus.write_ok(REG_SCRATCH, 32'hCAFE_F00D);
    expect_reg(REG_SCRATCH, 32'hCAFE_F00D, "SCRATCH");
    env.bus.read_ok(sched_reg(REG_ACTIVE_LO), value);
    if (value[0] != 1 || value[2] != 0 || value[5] != 0 || value[6] != 0)
      jsh_check::fail($sformatf("ACTIVE_LO 0x%08h does not show channel 0 active and 2, 5, 6 idle",
                                value));
    run_ms(1.5);
  endtask
endclass

// Host updates racing the writer across block edges
class jsh_test_err_update_late extends jsh_error_test;
  int accepted = 0;
  int refused = 0;

  function new(string name = "err_update_late");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("one_channel.scn");
    cfg.watchdog_cycles = 8_000_000;
    plan_channels(2);
    foreach (cfg.plans[p]) cfg.plans[p].rank = 0;
  endfunction

  task scenario_body();
    longint unsigned index_before;
    longint unsigned index_after;
    longint unsigned apply;
    longint unsigned low;
    longint unsigned last_apply = 0;
    longint unsigned writer;
    bit [31:0] result;
    int kind;
    int ch;

    start_tracking();
    run_ms(0.5);
    pause_polling();

    for (int round = 0; round < 24; round++) begin
      ch = round % 2;
      kind = (round < 4) ? round : $urandom_range(0, 3);

      // Leave the previous update more than 16 blocks behind
      do begin
        #(2000ns);
        index_now(0, index_before);
      end while (index_before / BLOCK_SAMPLES < last_apply + 18);
      poll_once();

      env.bus.write_ok(sched_reg(REG_CMD_DOPPLER), cfg.plans[ch].doppler_word + 32'($urandom_range(
                       0, 20000)) - 32'd10000);
      env.bus.write_ok(sched_reg(REG_CMD_CODE_CORR), 32'($urandom_range(0, 400)) - 32'd200);

      // Kind 0: two blocks late, 1: the current block at its end, 2: the next block, 3: ahead
      if (kind == 1 || kind == 2) begin
        do index_now(0, index_before); while (index_before % BLOCK_SAMPLES < 250);
      end else begin
        settled_writer(0, writer, index_before);
      end
      case (kind)
        0: apply = index_before / BLOCK_SAMPLES - 2;
        1: apply = index_before / BLOCK_SAMPLES;
        2: apply = index_before / BLOCK_SAMPLES + 1;
        default: apply = index_before / BLOCK_SAMPLES + 3;
      endcase
      env.stage_block(apply);
      env.command(OP_UPDATE, ch, result);
      index_now(0, index_after);

      // The writer at the command lies between these bounds
      low = (index_before >= 16) ? (index_before - 16) / BLOCK_SAMPLES : 0;
      if (result[3:0] == CMD_OK) begin
        accepted++;
        last_apply = apply;
        if (apply < low)
          jsh_check::fail($sformatf("update at block %0d accepted with the writer at %0d", apply, low));
      end else if (result[3:0] == CMD_UPDATE_LATE) begin
        refused++;
        if (apply >= index_after / BLOCK_SAMPLES)
          jsh_check::fail($sformatf("update at block %0d refused as late with the writer at most %0d",
                                    apply, index_after / BLOCK_SAMPLES));
      end else begin
        jsh_check::fail($sformatf("update at block %0d gave result %0d", apply, result[3:0]));
      end
    end
    start_checked_polling();
    run_ms(0.5);
    $display("updates: %0d accepted, %0d refused as late", accepted, refused);
    if (accepted == 0 || refused == 0) jsh_check::fail("updates did not meet both outcomes");
  endtask
endclass

// Bias commits in a run: one table per TIC, and every refusal of the commit rule
class jsh_test_err_bias_commit extends jsh_error_test;
  longint table_of[longint];

  function new(string name = "err_bias_commit");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.watchdog_cycles = 10_000_000;
    plan_channels(4);
  endfunction

  // Every measurement record of one TIC names the same table
  function void inspect(jsh_record record);
    longint tic;
    longint used;
    if (record.rtype() != REC_MEAS) return;
    tic  = longint'(record.words[1][63:32]);
    used = longint'(record.words[5][63:32]);
    if (!table_of.exists(tic)) table_of[tic] = used;
    else if (table_of[tic] != used)
      jsh_check::fail($sformatf("TIC %0d records use the tables of TIC %0d and %0d", tic,
                                table_of[tic], used));
  endfunction

  task stage_table(int seed);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      env.bus.write_ok(env.nco_reg(0, REG_NCO_CODE_BIAS0 + 16'(4 * i)), 32'(16'(seed * 977 + i * 131)));
      env.bus.write_ok(env.nco_reg(0, REG_NCO_CARR_BIAS0 + 16'(4 * i)), 32'(16'(-seed * 613 - i * 71)));
    end
  endtask

  task commit(longint unsigned tic, output bit [1:0] resp);
    env.bus.write(env.nco_reg(0, REG_NCO_COMMIT), 32'(tic), resp);
  endtask

  task wait_tic_count(longint unsigned target);
    longint unsigned count;
    do begin
      #(5000ns);
      tic_count(0, count);
    end while (count < target);
  endtask

  task scenario_body();
    longint unsigned count;
    longint unsigned count_after;
    longint unsigned first;
    longint unsigned next_sample;
    longint unsigned index;
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] refusal;

    stage_table(1);
    expect_write_refused(env.nco_reg(0, REG_NCO_COMMIT), 0, CMD_COMMIT_LATE, "commit with the TIC off");
    start_tracking();
    wait_tic_count(1);

    // A commit two TICs ahead, then the refusals while it is pending
    tic_count(0, count);
    first = count + 2;
    commit(first, resp);
    if (resp != 2'b00) jsh_check::fail($sformatf("commit for TIC %0d answered %0d", first, resp));
    env.bus.read_ok(env.nco_reg(0, REG_NCO_BIAS_STATUS), value);
    if (value[0] != 1 || value[31:8] != first[23:0])
      jsh_check::fail($sformatf("NCO_BIAS_STATUS 0x%08h with a commit for TIC %0d", value, first));
    expect_write_refused(env.nco_reg(0, REG_NCO_CODE_BIAS0), 32'h55, CMD_WRITE_LOCKED,
                         "staged bias while a commit is pending");
    expect_write_refused(env.nco_reg(0, REG_NCO_COMMIT), 32'(first + 3), CMD_BUSY,
                         "second commit while one is pending");

    // Taking effect, and BUSY until the next TIC has passed too
    clear_irq(IRQ_BIAS_COMMITTED);
    wait_tic_count(first + 1);
    #(1us);
    expect_irq(IRQ_BIAS_COMMITTED, 1, "commit in force");
    expect_reg(env.nco_reg(0, REG_NCO_BIAS_STATUS), 0, "NCO_BIAS_STATUS after the commit", 32'h1);
    expect_reg(env.nco_reg(0, REG_NCO_CODE_BIAS_ACT0 + 16'(4 * 3)), 32'(16'(977 + 3 * 131)),
               "NCO_CODE_ACT[3]", 32'hFFFF);
    expect_reg(env.nco_reg(0, REG_NCO_CARR_BIAS_ACT0 + 16'(4 * 3)), 32'(16'(-613 - 3 * 71)),
               "NCO_CARR_ACT[3]", 32'hFFFF);
    tic_count(0, count);
    commit(count + 2, resp);
    tic_count(0, count_after);
    if (count_after <= first + 1 && resp != 2'b10)
      jsh_check::fail("commit accepted before the previous one was in force for a full TIC");
    if (resp == 2'b00) first = count + 2;
    else begin
      env.bus.read_ok(REG_REFUSAL, refusal);
      if (count_after <= first + 1 && refusal[3:0] != CMD_BUSY)
        jsh_check::fail($sformatf("early commit refused with %0d", refusal[3:0]));
    end
    wait_tic_count(first + 2);

    // Late commits, then commits racing the writer over the next TIC sample
    stage_table(2);
    tic_count(0, count);
    expect_write_refused(env.nco_reg(0, REG_NCO_COMMIT), 32'(count - 1), CMD_COMMIT_LATE,
                         "commit for a passed TIC");
    for (int round = 0; round < 3; round++) begin
      tic_count(0, count);
      next_sample = env.model.bands[0].tic_sample(count);
      do index_now(0, index); while (index + 6 < next_sample);
      commit(count, resp);
      tic_count(0, count_after);
      if (resp == 2'b00) begin
        $display("commit for TIC %0d accepted a few samples before it", count);
        wait_tic_count(count + 2);
      end else begin
        env.bus.read_ok(REG_REFUSAL, refusal);
        if (refusal[3:0] != CMD_COMMIT_LATE || count_after <= count)
          jsh_check::fail($sformatf("commit for TIC %0d refused with %0d while TIC_COUNT was %0d",
                                    count, refusal[3:0], count_after));
        clear_irq(IRQ_CMD_REFUSED);
      end
      stage_table(3 + round);
    end
    run_ms(1.2);
    if (table_of.num() < 6) jsh_check::fail("too few TICs with measurement records");
  endtask
endclass

// A stalled or failing record path under full traffic: tracking goes on, records are counted
class jsh_test_err_record_path extends jsh_error_test;
  bit use_slverr;

  function new(string name, bit use_slverr);
    super.new(name);
    this.use_slverr = use_slverr;
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
    end
    cfg.watchdog_cycles = 12_000_000;
    plan_channels(NUM_CHANNELS);
    foreach (cfg.plans[p]) if (p % 2 == 0) cfg.plans[p].mode = MODE_CLOSED;
  endfunction

  task expect_all_active(string when);
    bit [31:0] value;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      env.bus.read_ok(chan_reg(c, REG_CH_STATE), value);
      if (value[1:0] != CH_ACTIVE)
        jsh_check::fail($sformatf("%s: channel %0d in state %0d, last stop reason %0d", when, c,
                                  value[1:0], value[7:4]));
    end
  endtask

  task stall();
    bit [31:0] value;
    env.mem.aw_ready_pct = 0;
    #(300us);
    expect_all_active("after 300 us without AWREADY");
    // Hold on until the record FIFO overflows, so drops are seen and counted
    for (int k = 0; k < 60; k++) begin
      env.bus.read_ok(WIN_MEAS + REG_REC_DROPPED, value);
      if (value != 0) break;
      #(100us);
    end
    #(50us);
    expect_all_active("at the end of the stall");
    env.mem.aw_ready_pct = 100;
    if (value == 0) jsh_check::fail("no record dropped during a 6 ms stall");
    expect_irq(IRQ_REC_DROP, 1, "records dropped");
  endtask

  task error_window(bit [1:0] resp);
    bit [31:0] value;
    env.mem.error_resp = resp;
    env.mem.error_low = cfg.ring_base;
    env.mem.error_high = cfg.ring_base + cfg.ring_size - 1;
    // Keep failing writes until one has hit, which takes a while at a low record rate
    for (int k = 0; k < 100; k++) begin
      #(20us);
      env.bus.read_ok(WIN_MEAS + REG_REC_STATUS, value);
      if (value[0]) break;
    end
    env.mem.error_low  = '1;
    env.mem.error_high = '0;
    env.bus.read_ok(WIN_MEAS + REG_REC_STATUS, value);
    if (value[0] != 1 || value[3:2] != resp)
      jsh_check::fail($sformatf("REC_STATUS 0x%08h after response %0d", value, resp));
    expect_irq(IRQ_REC_AXI_ERROR, 1, "record write error");
    #(400us);
    expect_all_active("while the writer is stopped");
    env.bus.read_ok(WIN_MEAS + REG_REC_DROPPED, value);
    if (value == 0) jsh_check::fail("no record counted while the writer was stopped");
    env.bus.write_ok(WIN_MEAS + REG_REC_STATUS, 1);
    #(1us);
    expect_reg(WIN_MEAS + REG_REC_STATUS, 0, "REC_STATUS after the clear", 32'h1);
    clear_irq(IRQ_REC_AXI_ERROR);
  endtask

  task scenario_body();
    record_check.lossy = 1;
    start_tracking();
    run_ms(0.8);
    if (use_slverr) begin
      error_window(2'b10);
      run_ms(0.5);
      error_window(2'b11);
    end else begin
      stall();
    end
    run_ms(0.8);
    expect_all_active("after the record path recovered");
  endtask
endclass

// A ring that the host stops draining
class jsh_test_err_ring_full extends jsh_error_test;
  function new(string name = "err_ring_full");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.ring_size = 1024;
    cfg.watchdog_cycles = 12_000_000;
    plan_channels(NUM_CHANNELS);
  endfunction

  task scenario_body();
    bit [31:0] write_offset;
    bit [31:0] read_offset;
    bit [31:0] value;
    int fill;
    int highest = 0;

    record_check.lossy = 1;
    env.bus.write_ok(WIN_MEAS + REG_RING_THRESHOLD, 512);
    clear_irq(IRQ_REC_THRESHOLD);
    start_tracking();
    run_ms(0.6);
    pause_polling();

    // Full means one word left free, never RING_WR equal to RING_RD
    for (int k = 0; k < 120; k++) begin
      #(50us);
      env.bus.read_ok(WIN_MEAS + REG_RING_WR, write_offset);
      env.bus.read_ok(WIN_MEAS + REG_RING_RD, read_offset);
      fill = (int'(write_offset) - int'(read_offset) + cfg.ring_size) % cfg.ring_size;
      if (fill > highest) highest = fill;
      if (k > 10 && write_offset == read_offset)
        jsh_check::fail("RING_WR caught up with RING_RD, the ring would read as empty");
      env.bus.read_ok(WIN_MEAS + REG_REC_DROPPED, value);
      if (value != 0 && k > 20) break;
    end
    if (highest < cfg.ring_size - 8 - 8 * REC_MEAS_WORDS || highest > cfg.ring_size - 8)
      jsh_check::fail($sformatf("highest fill %0d bytes of a %0d-byte ring", highest, cfg.ring_size));
    if (value == 0) jsh_check::fail("no record dropped with the ring full");
    expect_irq(IRQ_REC_THRESHOLD, 1, "fill over the threshold");
    expect_irq(IRQ_REC_DROP, 1, "records dropped");

    // The record that waited must not have fitted in the free space
    env.bus.read_ok(WIN_MEAS + REG_RING_WR, write_offset);
    fill = (int'(write_offset) - int'(read_offset) + cfg.ring_size) % cfg.ring_size;
    poll_once();
    if (env.ring.read_offset != int'(write_offset)) begin
      jsh_check::fail("RING_WR moved while the ring was full");
    end else begin
      #(2us);
      poll_once();
      if (last_taken.size() == 0)
        jsh_check::fail("no record written after the host freed the ring");
      else if (cfg.ring_size - 8 - fill >= 8 * last_taken[0].words.size())
        jsh_check::fail($sformatf("a %0d-word record waited with %0d bytes free",
                                  last_taken[0].words.size(), cfg.ring_size - fill));
    end
    start_checked_polling();
    run_ms(1.0);
  endtask
endclass

// Stop and restart on another satellite while the old run still has events in the chain
class jsh_test_err_restart extends jsh_error_test;
  int busy_seen = 0;

  function new(string name = "err_restart");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.watchdog_cycles = 12_000_000;
    plan_channels(6);
  endfunction

  task restart(int ch, jsh_sat sat);
    jsh_channel_plan plan;
    longint unsigned writer;
    bit [31:0] result;
    real rate;
    real code;
    longint unsigned block;

    env.writer_block(0, writer);
    stop_at(ch, writer + 1);
    plan = new();
    plan.ch = ch;
    plan.sat = sat.id;
    plan.band = 0;
    plan.slot_index = sat.slot + 7;
    rate = cfg.bands[0].rate_hz;
    for (int attempt = 0; attempt < 400; attempt++) begin
      env.writer_block(0, block);
      block += 3;
      code = env.adc[0].code_at(sat, block * BLOCK_SAMPLES);
      plan.doppler_word = jsh_frontend::word(env.adc[0].doppler_at(sat, block * BLOCK_SAMPLES) / rate);
      stage_cfg(0, plan.slot_index, MODE_OPEN, 0, plan.half_spacing, plan.doppler_word, int'($floor(code)));
      env.bus.write_ok(sched_reg(REG_CMD_CODE_FRAC), jsh_frontend::word(jsh_frontend::wrap_unit(code)));
      env.bus.write_ok(sched_reg(REG_CMD_CARR_FRAC), jsh_frontend::word(
                       env.adc[0].carrier_at(sat, block * BLOCK_SAMPLES)));
      env.stage_block(block);
      env.command(OP_START, ch, result);
      if (result[3:0] == CMD_OK) return;
      if (result[3:0] != CMD_BUSY) begin
        jsh_check::fail($sformatf("restart of channel %0d gave result %0d", ch, result[3:0]));
        return;
      end
      busy_seen++;
      #(200ns);
    end
    jsh_check::fail($sformatf("channel %0d never left BUSY after its stop", ch));
  endtask

  task scenario_body();
    jsh_sat sat;
    int ch;
    start_tracking();
    run_ms(0.7);
    for (int round = 0; round < 10; round++) begin
      ch = $urandom_range(0, 5);
      sat = env.scenario.sats[(6 + round) % env.scenario.sats.size()];
      restart(ch, sat);
      env.scoreboard.on_signal[ch] = 0;
      #($urandom_range(100, 400) * 1us);
    end
    run_ms(0.8);
    if (busy_seen == 0) jsh_check::fail("no restart met BUSY");
    $display("restarts met BUSY %0d times", busy_seen);
  endtask
endclass

// Host stops just before, on and after the block of a TIC sample
class jsh_test_err_stop_tic extends jsh_error_test;
  longint unsigned stop_block[NUM_CHANNELS];
  longint last_tic[NUM_CHANNELS];

  function new(string name = "err_stop_tic");
    super.new(name);
  endfunction

  function void setup();
    int count;
    cfg.scenario_path = case_file("all_small.scn");
    cfg.watchdog_cycles = 10_000_000;
    count = $urandom_range(4, NUM_CHANNELS < 10 ? NUM_CHANNELS : 10);
    cfg.dump_records = $urandom_range(0, 1);
    cfg.aw_ready_pct = $urandom_range(50, 100);
    cfg.b_delay_max = $urandom_range(0, 8);
    plan_channels(count);
  endfunction

  function void inspect(jsh_record record);
    int ch;
    if (record.rtype() != REC_MEAS) return;
    ch = record.channel();
    if (longint'(record.words[1][63:32]) > last_tic[ch]) last_tic[ch] = longint'(record.words[1][63:32]);
  endfunction

  task scenario_body();
    longint unsigned writer;
    longint unsigned base;
    longint unsigned sample;
    longint unsigned period = 20001;
    longint unsigned offsets[3] = '{156, 0, 223};
    longint want;
    int tic;

    foreach (last_tic[c]) last_tic[c] = -1;
    load_profile();
    env.writer_block(0, writer);
    base = (writer + 6) * BLOCK_SAMPLES + offsets[$urandom_range(0, 2)];
    env.bus.write_ok(env.tic_reg(0, REG_TIC_PERIOD), 32'(period));
    env.bus.write_ok(env.tic_reg(0, REG_TIC_BASE_LO), base[31:0]);
    env.bus.write_ok(env.tic_reg(0, REG_TIC_BASE_HI), {16'b0, base[47:32]});
    env.bus.write_ok(env.tic_reg(0, REG_TIC_CTRL), 1);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);

    // Each channel stops one block before, at or after the block of one of TICs 2 to 6
    foreach (cfg.plans[p]) begin
      tic = $urandom_range(2, 6);
      sample = base + tic * period;
      stop_block[cfg.plans[p].ch] = sample / BLOCK_SAMPLES + $urandom_range(0, 2) - 1;
      stop_at(cfg.plans[p].ch, stop_block[cfg.plans[p].ch]);
    end
    foreach (cfg.plans[p]) wait_idle(cfg.plans[p].ch, 12000);
    run_ms(0.3);
    poll_once();

    foreach (cfg.plans[p]) begin
      int ch = cfg.plans[p].ch;
      want = -1;
      for (int k = 0; base + k * period < stop_block[ch] * BLOCK_SAMPLES; k++) want = k;
      if (last_tic[ch] != want)
        jsh_check::fail($sformatf("channel %0d stopped at block %0d has records up to TIC %0d, expected %0d",
                                  ch, stop_block[ch], last_tic[ch], want));
    end
  endtask
endclass

// A band's ADC clock outruns the core for a moment
class jsh_test_err_fifo_overrun extends jsh_error_test;
  int band;

  function new(string name = "err_fifo_overrun");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
      plan_channels(8);
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
      plan_channels(6);
    end
    cfg.watchdog_cycles = 10_000_000;
    band = 0;
    expect_overrun[0] = 0;
    expect_dropped[0] = -1;
  endfunction

  task scenario_body();
    longint unsigned index;
    longint unsigned from_sample;
    longint unsigned writer;
    bit [31:0] status;
    bit [7:0] old_gen;
    real half_period;

    start_tracking();
    run_ms(0.7);

    // Keep the burst clear of TIC samples, and let the model fall behind the design
    do index_now(band, index);
    while ((index + 20000 - env.model.bands[band].tic_sample(0) % 20000) % 20000 > 2000);
    pause_polling();
    from_sample = env.model.bands[band].index_seen;
    old_gen = env.model.bands[band].tbgen;
    #(80us);
    clear_irq(IRQ_TIMEBASE_B0 + band);
    clear_irq(IRQ_CH_ERROR_STOP);

    half_period = env.adc_vif[band].half_period;
    env.adc_vif[band].half_period = 1.0;
    #(2us);
    env.adc_vif[band].half_period = half_period;
    #(20us);

    adopt_error_stops(band, STOP_INPUT_LOST, from_sample);
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[0] != 1) jsh_check::fail("overrun flag not set");
    if (status[15:8] == old_gen) jsh_check::fail("time-base generation unchanged by the overrun");
    env.model.bands[band].tbgen = status[15:8];
    record_check.open_tbgen_window(band, from_sample, env.monitor[band].count + 4 * BLOCK_SAMPLES, old_gen);
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "time base broken");
    expect_irq(IRQ_CH_ERROR_STOP, 1, "channels stopped on lost input");
    env.bus.write_ok(env.input_reg(band, REG_IN_STATUS), 1);
    expect_reg(env.input_reg(band, REG_IN_STATUS), 0, "overrun flag after the clear", 32'h1);

    // New runs on blocks after the break are bit-exact again
    start_checked_polling();
    foreach (cfg.plans[p]) if (cfg.plans[p].band == band) env.start_on_truth(cfg.plans[p]);
    run_ms(1.2);
  endtask
endclass

// An ADC reset of one band alone, with samples offered in reset and in the cycle after it
class jsh_test_err_reset_adc extends jsh_error_test;
  int band;

  function new(string name = "err_reset_adc");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
      plan_channels(8);
      band = 1;
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
      plan_channels(6);
      band = 0;
    end
    cfg.watchdog_cycles = 10_000_000;
  endfunction

  // Valid set on falling edges, so the driver's own writes on rising edges cannot hide it
  task offer_samples(int cycles);
    repeat (cycles) begin
      @(negedge env.adc_vif[band].clk);
      env.adc_vif[band].valid  = 1;
      env.adc_vif[band].data_i = 4'($urandom());
      env.adc_vif[band].data_q = 4'($urandom());
    end
  endtask

  task scenario_body();
    longint unsigned from_sample;
    longint unsigned index;
    longint unsigned flushed;
    bit [31:0] status;
    bit [7:0] old_gen;

    start_tracking();
    run_ms(0.8);
    pause_polling();
    from_sample = env.model.bands[band].index_seen;
    old_gen = env.model.bands[band].tbgen;
    #(80us);
    clear_irq(IRQ_TIMEBASE_B0 + band);

    // Reset in mid-stream, samples offered all through it
    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 0;
    env.adc[band].enable = 0;
    offer_samples(30);
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[1] != 1) jsh_check::fail("IN_STATUS does not show the ADC side in reset");
    offer_samples(30);
    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 1;
    offer_samples(1);
    @(posedge env.adc_vif[band].clk);
    #(3us);

    // Samples still in the FIFO at the reset were flushed and never counted
    index_now(band, index);
    flushed = env.monitor[band].count - index;
    if (flushed > 16) jsh_check::fail($sformatf("%0d samples lost across the reset", flushed));
    repeat (flushed) void'(env.model.bands[band].samples.pop_back());
    env.monitor[band].count = index;
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[1] != 0) jsh_check::fail("IN_STATUS still shows the ADC side in reset");
    if (status[0] != 0) jsh_check::fail("an ADC reset set the overrun flag");

    adopt_error_stops(band, STOP_INPUT_LOST, from_sample);
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[15:8] == old_gen) jsh_check::fail("time-base generation unchanged by the ADC reset");
    env.model.bands[band].tbgen = status[15:8];
    record_check.open_tbgen_window(band, from_sample, index + 4 * BLOCK_SAMPLES, old_gen);
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "ADC reset");
    expect_irq(IRQ_CH_ERROR_STOP, 1, "channels stopped by the ADC reset");

    env.adc[band].enable = 1;
    start_checked_polling();
    #(20us);
    foreach (cfg.plans[p]) if (cfg.plans[p].band == band) env.start_on_truth(cfg.plans[p]);
    run_ms(1.2);
  endtask
endclass

// A core reset in mid-traffic. The plain test resets with a record write waiting for its
// address handshake and nothing else open. The in-flight variant holds write data and responses
// back, so that the reset finds bursts half written and responses owed.
class jsh_test_err_reset_core extends jsh_error_test;
  bit in_flight;

  function new(string name = "err_reset_core", bit in_flight = 0);
    super.new(name);
    this.in_flight = in_flight;
  endfunction

  function void setup();
    cfg.scenario_path = (NUM_BANDS == 2) ? case_file("all_large.scn") : case_file("all_small.scn");
    if (NUM_BANDS == 2) cfg.bands[1].used = 1;
    cfg.watchdog_cycles = 10_000_000;
    plan_channels(6);
  endfunction

  // Let the accepted bursts finish, then hold the next address so it is pending at the reset
  task hold_address();
    int waits;
    env.mem.aw_ready_pct = 0;
    waits = 0;
    do begin
      #(1us);
      waits++;
    end while (env.mem.aw_queue.size() > 0 && waits < 100);
    #(5us);
    for (int id = 0; id < 16; id++)
      if (env.mem.b_waiting[id].size() > 0) jsh_check::fail("write response still owed at the reset");
    pause_polling();
    for (int k = 0; k < 3000 && env.axi_vif.awvalid !== 1'b1; k++) #(1us);
    if (env.axi_vif.awvalid !== 1'b1) jsh_check::fail("no record write waiting for AWREADY");
  endtask

  // Aims for an owed response and a half-written burst at once, and settles for either one
  // after 3 ms, because the chapter sets no number of bursts in flight. Records come in
  // bunches at the TICs, so the wait can be long.
  task hold_bursts();
    int owed;
    bit half_written;
    pause_polling();
    env.mem.w_ready_pct = 20;
    env.mem.b_delay_max = 2000;
    for (int k = 0; k < 1_000_000; k++) begin
      @(posedge env.core_vif.clk);
      owed = 0;
      foreach (env.mem.b_waiting[id]) owed += env.mem.b_waiting[id].size();
      half_written = env.mem.current_write != null && env.mem.current_beat > 0;
      if (owed > 0 && half_written) break;
    end
    $display("%t: reset with %0d write responses owed, %0s burst half written", $time, owed,
             half_written ? "a" : "no");
    if (owed == 0 && !half_written) jsh_check::fail("no write burst in flight at the reset");
  endtask

  // Samples that reach the design from here on belong to no model
  task assert_reset();
    jsh_ref_model discard;
    discard = new();
    foreach (env.monitor[b]) env.monitor[b].model = discard;
    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 0;
    env.mem.reset();
    $display("%t: core reset asserted with AWVALID %b", $time, env.axi_vif.awvalid);
    $display("%t: memory dropped %0d addresses, %0d half-written bursts, %0d responses, %0d reads",
             $time, env.mem.dropped_addresses, env.mem.dropped_partial_bursts,
             env.mem.dropped_responses, env.mem.dropped_reads);
  endtask

  // Release at the next clock edge, a register read offered at once, then a fresh model and
  // a new run from the reset values
  task release_and_restart();
    bit [31:0] value;
    bit [1:0] resp;
    @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 1;
    $display("%t: core reset released, register read offered at once", $time);
    env.mem.aw_ready_pct = cfg.aw_ready_pct;
    env.mem.w_ready_pct = cfg.w_ready_pct;
    env.mem.b_delay_max = cfg.b_delay_max;
    env.bus.read(REG_ID, value, resp);
    if (resp != 2'b00 || value != JSH_ID_VALUE)
      jsh_check::fail($sformatf("first read after the reset gave 0x%08h, response %0d", value, resp));
    #(2000ns);

    env.model = new();
    env.scoreboard = new(env.model);
    env.bus.model = env.model;
    foreach (env.monitor[b]) begin
      env.monitor[b].model = env.model;
      env.monitor[b].count = 0;
    end
    record_check.restart();
    env.starts = 0;
    check_reset_values(0);
    env.configure();
    foreach (env.adc[b]) env.adc[b].enable = cfg.bands[b].used;
    #(20us);
    start_tracking();
    run_ms(1.2);
  endtask

  task scenario_body();
    start_tracking();
    run_ms(0.8);
    if (in_flight) hold_bursts();
    else hold_address();

    // Samples go on through the reset and must be dropped uncounted
    assert_reset();
    repeat (2) begin
      @(posedge env.core_vif.clk);
      $display("%t: in reset, slave ready %b%b%b valid %b%b, master valid %b%b%b", $time,
               env.axil_vif.awready, env.axil_vif.wready, env.axil_vif.arready, env.axil_vif.bvalid,
               env.axil_vif.rvalid, env.axi_vif.awvalid, env.axi_vif.wvalid, env.axi_vif.arvalid);
    end
    repeat (28) @(posedge env.core_vif.clk);
    foreach (env.adc[b]) env.adc[b].enable = 0;
    #(200ns);
    release_and_restart();
  endtask
endclass

// A core reset that is low at exactly one clock edge, with channels running, the lanes on the
// block that reached the ring last and a record write waiting for its address. The ADC streams
// stop 600 ns before the reset. Which samples a reset this short lets through the input FIFO is
// not specified, and with the streams quiet the new run starts from sample 0 either way.
class jsh_test_err_reset_pulse extends jsh_test_err_reset_core;
  function new(string name = "err_reset_pulse");
    super.new(name);
  endfunction

  task scenario_body();
    start_tracking();
    run_ms(0.8);
    hold_address();

    while ((env.monitor[0].count - BLANK_DELAY) % BLOCK_SAMPLES != 2) @(posedge env.adc_vif[0].clk);
    foreach (env.adc[b]) env.adc[b].enable = 0;
    #(600ns);
    assert_reset();
    release_and_restart();
  endtask
endclass

// A host stop and a LOST stop at one block end with LOST, whichever of them reaches the
// scheduler first, at update delays of 0, 1 and 3. The channels run their code at about 0.46
// chip a sample on noise with code aiding and the DLL off, so that every epoch follows from the
// start alone. With the LOST threshold at its top and LOST_MS at 1, the dump that ends the
// first C/N0 period (dump 50) turns the channel LOST.
class jsh_test_err_stop_tie extends jsh_error_test;
  localparam bit [31:0] CODE_CORR = 32'h7000_0000;
  localparam int LOST_DUMP = 50;
  localparam int SLOT = 3;

  function new(string name = "err_stop_tie");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("one_channel.scn");
    cfg.watchdog_cycles = 8_000_000;
  endfunction

  // Apply block of the LOST update of a channel started at chip 0 of a block
  function longint unsigned lost_block(longint unsigned start_block, int delay);
    longint unsigned word;
    longint unsigned span;
    longint unsigned sample;
    word = longint'(32'(env.model.bands[0].chip_rate + CODE_CORR));
    span = longint'(LOST_DUMP) * 511 * (longint'(1) << 32);
    sample = start_block * BLOCK_SAMPLES + (span + word - 1) / word;
    return sample / BLOCK_SAMPLES + 1 + delay;
  endfunction

  task start_fast(int ch, longint unsigned block);
    stage_cfg(0, SLOT, MODE_CLOSED);
    env.bus.write_ok(sched_reg(REG_CMD_CODE_CORR), CODE_CORR);
    env.stage_block(block);
    env.command_ok(OP_START, ch);
  endtask

  task wait_lost(int ch);
    bit [31:0] state;
    for (int k = 0; k < 20000; k++) begin
      env.bus.read_ok(WIN_LOOP + REG_LOOP_CH0 + 16'(ch) * LOOP_CH_STRIDE, state);
      if (state[1:0] == 2'd2) return;
      #(200ns);
    end
    jsh_check::fail($sformatf("channel %0d never went LOST", ch));
  endtask

  task wait_writer(longint unsigned block);
    longint unsigned writer;
    do begin
      #(500ns);
      env.writer_block(0, writer);
    end while (writer < block);
  endtask

  // Channel 0 gets its host stop right after the start. Channel 1 gets it two blocks ahead of
  // the writer with no update delay, and otherwise once the loop has declared it LOST.
  task tie_case(int delay);
    longint unsigned writer;
    longint unsigned apply[2];
    longint unsigned block;
    bit [31:0] state;
    bit [31:0] low;
    jsh_channel_model channel;

    env.bus.write_ok(sched_reg(REG_UPDATE_DELAY), 32'(delay));
    env.writer_block(0, writer);
    for (int ch = 0; ch < 2; ch++) begin
      start_fast(ch, writer + 2 + 3 * ch);
      apply[ch] = lost_block(writer + 2 + 3 * ch, delay);
    end
    stop_at(0, apply[0]);
    $display("%t: update delay %0d, channel 0 host stop at block %0d", $time, delay, apply[0]);
    if (delay == 0) wait_writer(apply[1] - 2);
    else wait_lost(1);
    env.writer_block(0, writer);
    stop_at(1, apply[1]);
    $display("%t: update delay %0d, channel 1 host stop at block %0d with the writer at %0d%s",
             $time, delay, apply[1], writer, (delay == 0) ? "" : ", after LOST");

    for (int ch = 0; ch < 2; ch++) wait_idle(ch, 8000);
    poll_once();
    for (int ch = 0; ch < 2; ch++) begin
      env.bus.read_ok(chan_reg(ch, REG_CH_STATE), state);
      env.bus.read_ok(chan_reg(ch, REG_CH_BLOCK_LO), low);
      block = longint'(low);
      $display("channel %0d, update delay %0d: stop reason %0d at block %0d, host stop at %0d",
               ch, delay, state[7:4], block, apply[ch]);
      if (state[7:4] != 4'(STOP_LOST) || block != apply[ch])
        jsh_check::fail($sformatf(
                        "channel %0d, update delay %0d: stop reason %0d at block %0d, expected LOST at %0d",
                        ch, delay, state[7:4], block, apply[ch]));
      // The case only counts when the model's loop went LOST for the very block of the host stop
      channel = env.model.channels[ch];
      if (channel.lost_sample != apply[ch] * BLOCK_SAMPLES)
        jsh_check::fail($sformatf("channel %0d, update delay %0d: the model went LOST at sample %0d, not at the host stop",
                                  ch, delay, channel.lost_sample));
      else env.cov.channel_events.sample(4);
    end
  endtask

  task scenario_body();
    load_profile();
    env.bus.write_ok(WIN_LOOP + 16'h1C, 0);
    env.bus.write_ok(env.nco_reg(0, REG_NCO_RATIO0 + 16'(4 * SLOT)), 0);
    env.bus.write_ok(WIN_LOOP + REG_LOOP_CN0_LOST, 32'h1E00_FFFF);
    env.bus.write_ok(WIN_LOOP + REG_LOOP_LOST_MS, 1);
    env.enable_tic(0);
    start_checked_polling();
    // An epoch here is 4.3 blocks, and with a delay of 4 or more a loop update would still be
    // pending when the next one arrives, which this test does not set out to check
    tie_case(0);
    tie_case(1);
    tie_case(3);
  endtask
endclass

// Registers and a short run after a start from random flop and memory contents
class jsh_test_err_random_init extends jsh_error_test;
  function new(string name = "err_random_init");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("one_channel.scn");
    cfg.watchdog_cycles = 6_000_000;
    plan_channels(2);
    foreach (cfg.plans[p]) cfg.plans[p].rank = 0;
  endfunction

  task scenario_body();
    check_reset_values(1);
    start_tracking();
    run_ms(1.5);
  endtask
endclass

// Power-up with both ADC clocks stopped and a core reset of three cycles. Then each band in
// turn has its ADC reset driven low, its clock started at 40 MHz, the reset held for four
// edges and released. Every ADC edge from the first one carries a sample, and the samples of
// the edges in reset and of the first edges after the release must be dropped uncounted.
class jsh_test_err_adc_late_clock extends jsh_error_test;
  localparam int CORE_RESET_CYCLES = 3;
  localparam int ADC_RESET_EDGES = 4;
  localparam int RELEASE_DROPS = 10;

  function new(string name = "err_adc_late_clock");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
    end
    foreach (cfg.bands[b]) begin
      cfg.bands[b].rate_khz = 40000;
      cfg.bands[b].rate_hz  = 40.0e6;
    end
    cfg.watchdog_cycles = 6_000_000;
    plan_channels(2);
  endfunction

  task offer_junk(int band);
    env.adc_vif[band].valid  = 1;
    env.adc_vif[band].data_i = 4'($urandom());
    env.adc_vif[band].data_q = 4'($urandom());
  endtask

  // Junk is set on falling edges, where the driver's own writes on rising edges cannot hide
  // it. The driver takes over on the last dropped edge, so its first sample meets the first
  // edge that must take one, and the monitor counts from there into the model.
  task start_adc_side(int band);
    jsh_ref_model discard;
    discard = new();
    env.monitor[band].model = discard;

    env.adc_vif[band].rst_n = 0;
    offer_junk(band);
    env.adc_vif[band].half_period = env.adc_half_period(band);
    repeat (ADC_RESET_EDGES - 1) begin
      @(negedge env.adc_vif[band].clk);
      offer_junk(band);
    end
    @(posedge env.adc_vif[band].clk);
    env.adc_vif[band].rst_n <= 1;

    repeat (RELEASE_DROPS) begin
      @(negedge env.adc_vif[band].clk);
      offer_junk(band);
    end
    env.adc[band].enable = cfg.bands[band].used;
    @(negedge env.adc_vif[band].clk);
    env.monitor[band].count = 0;
    env.monitor[band].model = env.model;
    $display("%t: band %0d ADC reset released, samples counted from the next edge", $time, band);
  endtask

  task power_up();
    env.core_vif.rst_n <= 0;
    foreach (env.adc_vif[b]) env.adc_vif[b].rst_n = 1;
    env.start_agents();
    foreach (env.monitor[b]) env.monitor[b].accepting = 1;
    repeat (CORE_RESET_CYCLES) @(posedge env.core_vif.clk);
    env.core_vif.rst_n <= 1;
    foreach (env.adc_vif[b]) start_adc_side(b);

    // The format written here is the reset format, so samples already in the pipeline are
    // formatted alike
    env.configure();
  endtask

  task expect_quiet_adc_side(int band);
    bit [31:0] status;
    bit [31:0] dropped;
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    env.bus.read_ok(env.input_reg(band, REG_IN_DROPPED), dropped);
    if (status[0] != 0) jsh_check::fail($sformatf("band %0d: overrun flag set by the power-up", band));
    if (status[1] != 0) jsh_check::fail($sformatf("band %0d: ADC side still shown in reset", band));
    if (status[15:8] != 0)
      jsh_check::fail($sformatf("band %0d: time-base generation %0d after the power-up", band,
                                status[15:8]));
    if (dropped != 0)
      jsh_check::fail($sformatf("band %0d: %0d samples counted as dropped by the power-up", band,
                                dropped));
  endtask

  // Channels start on block 0, so the records cover the first sample taken. Blocks up to 14
  // behind the writer are accepted.
  task scenario_body();
    bit [31:0] irqs;
    foreach (cfg.bands[b]) if (cfg.bands[b].used) expect_quiet_adc_side(b);
    irq_status(irqs);
    if (irqs != 0) jsh_check::fail($sformatf("IRQ_STATUS 0x%08h after the power-up", irqs));

    load_profile();
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.enable_tic(b);
    start_checked_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p], 0);
    run_ms(1.5);
  endtask
endclass

function automatic jsh_test jsh_make_error_test(string name);
  case (name)
    "err_admission": begin
      jsh_test_err_admission test = new();
      return test;
    end
    "err_cmd_results": begin
      jsh_test_err_cmd_results test = new();
      return test;
    end
    "err_update_late": begin
      jsh_test_err_update_late test = new();
      return test;
    end
    "err_bias_commit": begin
      jsh_test_err_bias_commit test = new();
      return test;
    end
    "err_record_stall": begin
      jsh_test_err_record_path test = new(name, 0);
      return test;
    end
    "err_record_slverr": begin
      jsh_test_err_record_path test = new(name, 1);
      return test;
    end
    "err_ring_full": begin
      jsh_test_err_ring_full test = new();
      return test;
    end
    "err_restart": begin
      jsh_test_err_restart test = new();
      return test;
    end
    "err_stop_tic": begin
      jsh_test_err_stop_tic test = new();
      return test;
    end
    "err_fifo_overrun": begin
      jsh_test_err_fifo_overrun test = new();
      return test;
    end
    "err_reset_adc": begin
      jsh_test_err_reset_adc test = new();
      return test;
    end
    "err_reset_core": begin
      jsh_test_err_reset_core test = new();
      return test;
    end
    "err_random_init": begin
      jsh_test_err_random_init test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
