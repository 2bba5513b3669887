// Meander unit at the top level: its register window, symbol sync and the switch to the loop

class jsh_test_meander_window extends jsh_test;
  function new(string name = "meander_window");
    super.new(name);
  endfunction

  function void setup();
    cfg.scenario_path = case_file("one_channel.scn");
    cfg.signal_ms = 3.0;
    plan_channels(1);
  endfunction

  task expect_read(bit [15:0] offset, bit [31:0] want, string what);
    bit [31:0] value;
    env.bus.read_ok(WIN_MTM + offset, value);
    jsh_check::expect_equal(value, want, what);
  endtask

  task expect_error(bit write, bit [15:0] offset);
    bit [31:0] value;
    bit [1:0] resp;
    if (write) env.bus.write(WIN_MTM + offset, 32'h1, resp);
    else env.bus.read(WIN_MTM + offset, value, resp);
    jsh_check::expect_equal(resp, 2'b10, $sformatf("response at 0x%04h", WIN_MTM + offset));
    if (!write) jsh_check::expect_equal(value, 0, $sformatf("SLVERR data at 0x%04h",
                                                            WIN_MTM + offset));
  endtask

  task body();
    bit [31:0] value;
    bit [1:0] resp;

    // Reset values and field masks
    expect_read(REG_MTM_SYNC, 32'h1410_00C8, "MTM_SYNC");
    expect_read(REG_MTM_PATTERN, 32'h3E37_5096, "MTM_PATTERN");
    expect_read(REG_MTM_MARK, 32'h0000_0203, "MTM_MARK");
    expect_read(REG_MTM_COH, 32'h0000_AAAA, "MTM_COH");
    expect_read(REG_MTM_FIFO, 0, "MTM_FIFO when empty");
    expect_read(REG_MTM_FIFO_STATUS, 0, "MTM_FIFO_STATUS");
    for (int c = 0; c < NUM_CHANNELS; c++)
      expect_read(REG_MTM_CH0 + 16'(4 * c), 0, $sformatf("MTM_CH%0d before any start", c));
    env.bus.write_ok(WIN_MTM + REG_MTM_PATTERN, '1);
    env.bus.write_ok(WIN_MTM + REG_MTM_MARK, '1);
    env.bus.write_ok(WIN_MTM + REG_MTM_COH, '1);
    expect_read(REG_MTM_PATTERN, 32'h3FFF_FFFF, "MTM_PATTERN mask");
    expect_read(REG_MTM_MARK, 32'h0000_0F1F, "MTM_MARK mask");
    expect_read(REG_MTM_COH, 32'h0000_FFFF, "MTM_COH mask");
    env.bus.write_ok(WIN_MTM + REG_MTM_PATTERN, 32'h3E37_5096);
    env.bus.write_ok(WIN_MTM + REG_MTM_MARK, 32'h0000_0203);
    env.bus.write_ok(WIN_MTM + REG_MTM_COH, 32'h0000_AAAA);
    expect_error(0, 16'h018);
    expect_error(1, 16'h018);
    expect_error(0, 16'h0FC);
    expect_error(0, REG_MTM_CH0 + 16'(4 * NUM_CHANNELS));

    // Settings are locked while a channel runs
    load_profile();
    env.start_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    env.run_signal(1.0);
    env.bus.write(WIN_MTM + REG_MTM_SYNC, 32'h0000_0001, resp);
    jsh_check::expect_equal(resp, 2'b10, "response to a settings write while a channel runs");
    env.bus.read_ok(REG_REFUSAL, value);
    jsh_check::expect_equal({value[31:16], value[3:0]}, {WIN_MTM + REG_MTM_SYNC, 4'(CMD_WRITE_LOCKED)
                            }, "REFUSAL after the locked write");
    expect_read(REG_MTM_SYNC, 32'h1410_00C8, "MTM_SYNC after the locked write");
    env.run_signal(cfg.signal_ms);
  endtask
endclass

// A low minimum count gives sync within the run, and the loop then integrates the
// coherent length of MTM_COH. Every record, NCO update and FIFO entry follows the model.
class jsh_test_meander_switch extends jsh_test;
  bit [31:0] sync_word;
  bit [31:0] coh_word;
  int min_entries;

  function new(string name = "meander_switch", bit [31:0] sync_word = 32'h0001_0008,
               bit [31:0] coh_word = 32'h0000_0005, int min_entries = 0);
    super.new(name);
    this.sync_word = sync_word;
    this.coh_word = coh_word;
    this.min_entries = min_entries;
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.signal_ms = 20.0;
    cfg.tic_ms = 0.5;
    plan_channels(4);
    foreach (cfg.plans[p]) begin
      cfg.plans[p].mode = (p % 2 == 0) ? MODE_CLOSED : MODE_OPEN;
      cfg.plans[p].doppler_offset_hz = 10.0 * (p - 1.5);
    end
  endfunction

  // The FIFO is read after the environment's drain, so this test ends the run itself
  task body();
    env.bus.write_ok(WIN_MTM + REG_MTM_SYNC, sync_word);
    env.bus.write_ok(WIN_MTM + REG_MTM_COH, coh_word);
    super.body();
    env.finish();
    check_after_finish();
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask

  // After the drain every FIFO entry the model offered must be there, in order
  task check_after_finish();
    bit [31:0] value;
    bit [31:0] entry;
    int read_count;
    int sent;
    int switched;
    read_count = 0;
    forever begin
      env.bus.read_ok(WIN_MTM + REG_MTM_FIFO, value);
      if (value == 0) break;
      read_count++;
      if (env.model.mtm.fifo.size() == 0) begin
        jsh_check::fail($sformatf("FIFO entry 0x%08h that the model lacks", value));
        continue;
      end
      entry = env.model.mtm.fifo.pop_front();
      jsh_check::expect_equal(value, entry, $sformatf("FIFO entry %0d", read_count));
    end
    jsh_check::expect_equal(env.model.mtm.fifo.size(), 0, "FIFO entries left in the model");
    for (int c = 0; c < NUM_CHANNELS; c++)
      expect_read_zero(REG_MTM_CH0 + 16'(4 * c), $sformatf("MTM_CH%0d after the stop", c));

    sent = 0;
    switched = 0;
    foreach (cfg.plans[p]) begin
      sent += env.model.channels[cfg.plans[p].ch].mtm_switches;
      switched += env.model.channels[cfg.plans[p].ch].loop.switches_applied;
    end
    $display("%s: %0d switches sent, %0d applied by the loop, %0d FIFO entries", name, sent,
             switched, read_count);
    if (switched == 0) jsh_check::fail("no channel reached symbol sync and its switch");
    if (read_count < min_entries)
      jsh_check::fail($sformatf("%0d FIFO entries, at least %0d expected", read_count, min_entries));
  endtask

  task expect_read_zero(bit [15:0] offset, string what);
    bit [31:0] value;
    env.bus.read_ok(WIN_MTM + offset, value);
    jsh_check::expect_equal(value, 0, what);
  endtask
endclass
