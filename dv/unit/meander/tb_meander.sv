// Meander and time-mark unit: annotations, switches and FIFO entries against
// the reference model, and string epochs against the signal truth
module tb_meander;
  import jsh_pkg::*;
  import jsh_model_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000000;
  localparam int SAMPLES_PER_MS = 20000;
  localparam int STRING_SYMBOLS = 200;
  localparam int DATA_SYMBOLS = 170;
  localparam logic [29:0] MARK_PATTERN = 30'h3E37_5096;
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jsh_reg_if reg_bus (.clk(clk));
  logic in_valid = 1'b0;
  chain_event_t in_ev = '0;
  logic in_ready;
  logic out_valid;
  chain_event_t out_ev;
  logic out_ready = 1'b1;
  logic sym_valid;
  sym_switch_t sym;
  logic irq_overflow;

  jsh_meander dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg_req     (reg_bus.req),
      .o_reg_rsp     (reg_bus.rsp),
      .i_cev_valid   (in_valid),
      .i_cev         (in_ev),
      .o_cev_ready   (in_ready),
      .o_cev_valid   (out_valid),
      .o_cev         (out_ev),
      .i_cev_ready   (out_ready),
      .o_sym_valid   (sym_valid),
      .o_sym         (sym),
      .o_irq_overflow(irq_overflow)
  );

  int errors = 0;
  int cycle = 0;
  string test_name;
  int seed = 1;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("FAIL: stopped after %0d errors", errors);
      $fatal(1, "meander");
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  jsh_mtm_model model = new();

  // Register bus, shared by the test and the FIFO reader
  jsh_reg_driver bus = new(reg_bus, WIN_MTM);

  // The model takes every write that the unit accepted
  task automatic reg_write(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] wdata);
    reg_rsp_t rsp;
    bus.write(offset, wdata, rsp);
    if (rsp.error || rsp.refused)
      fail($sformatf("write %h = %h: error %0b refused %0b", offset, wdata, rsp.error, rsp.refused));
    else jsh_mtm_window::apply(model, offset, wdata);
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] offset, output logic [31:0] rdata);
    reg_rsp_t rsp;
    bus.read(offset, rdata, rsp);
    if (rsp.error) fail($sformatf("read %h: error", offset));
  endtask

  // Expectations. The model's FIFO holds the entries still to be read.
  chain_event_t expect_ev[$];
  mtm_ann_t expect_ann[$];
  sym_switch_t expect_sym[$];
  int expect_entry_epoch[$];
  int expect_entry_ch[$];

  // Signal truth of each channel
  typedef struct {
    int offset;
    int string_offset;
    bit alternate;
    bit invert;
    real amplitude;
    real noise;
    int flip_symbol;
    int epoch;
    int generation;
    int profile;
    longint base;
    bit [31:0] epoch_base;
    int false_offset;
    int false_until_ms;
    bit unlocked_ms[int];
    bit data[int];
  } truth_t;

  truth_t truth[NUM_CHANNELS];

  // Results seen
  int switches_seen[NUM_CHANNELS];
  int switch_phase[NUM_CHANNELS];
  int returns_seen[NUM_CHANNELS];
  int first_switch_phase[NUM_CHANNELS];
  bit [31:0] last_switch_epoch[NUM_CHANNELS];
  int phase_lock_checked = 0;
  int phase_lock_clear = 0;
  longint string_samples[NUM_CHANNELS][$];
  bit string_locks[NUM_CHANNELS][$];
  bit string_polarity[NUM_CHANNELS][$];
  int entries_seen = 0;
  int bits_checked = 0;
  int symbols_checked = 0;

  // Weak signals have symbol errors of their own, which are counted instead
  bit count_symbol_errors = 1'b0;
  int symbol_errors = 0;

  function automatic int symbol_number(int ch, int ms);
    return (ms + truth[ch].offset) / 10;
  endfunction

  // Before false_until_ms the signal carries its symbols on a false phase
  function automatic int sent_symbol_number(int ch, int ms);
    if (ms < truth[ch].false_until_ms) return (ms + truth[ch].false_offset) / 10;
    return symbol_number(ch, ms);
  endfunction

  function automatic bit data_bit(int ch, int string_number, int bit_index);
    int key = string_number * 100 + bit_index;
    if (truth[ch].alternate) return bit'(bit_index % 2);
    if (!truth[ch].data.exists(key)) truth[ch].data[key] = bit'($urandom_range(0, 1));
    return truth[ch].data[key];
  endfunction

  function automatic bit true_symbol(int ch, int global_symbol);
    int position = (global_symbol + truth[ch].string_offset) % STRING_SYMBOLS;
    int string_number = (global_symbol + truth[ch].string_offset) / STRING_SYMBOLS;
    if (position < DATA_SYMBOLS) begin
      return data_bit(ch, string_number, position / 2) ^ bit'(position % 2);
    end
    return MARK_PATTERN[29-(position-DATA_SYMBOLS)];
  endfunction

  function automatic int string_position(int ch, int global_symbol);
    return (global_symbol + truth[ch].string_offset) % STRING_SYMBOLS;
  endfunction

  function automatic real gauss();
    real u1 = ($urandom_range(1, 1000000)) / 1000001.0;
    real u2 = ($urandom_range(0, 1000000)) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic chain_event_t make_event(int ch, ev_kind_e kind);
    chain_event_t cev = '0;
    cev.ev.kind = kind;
    cev.ev.ch = ch_t'(ch);
    cev.ev.gen = gen_t'(truth[ch].generation);
    cev.ev.profile = 2'(truth[ch].profile);
    cev.ev.mode = MODE_CLOSED;
    cev.ev.epoch = 32'(truth[ch].epoch) + truth[ch].epoch_base;
    cev.ev.sample = sidx_t'(truth[ch].base + longint'(truth[ch].epoch) * SAMPLES_PER_MS);
    cev.loop.state = TRK_PLL;
    cev.loop.coh_ms = 4'd1;
    return cev;
  endfunction

  function automatic chain_event_t make_dump(int ch, bit flip, bit coasted);
    chain_event_t cev = make_event(ch, EV_DUMP);
    corr_acc_t acc = '0;
    int ms = truth[ch].epoch - 1;
    int g = sent_symbol_number(ch, ms);
    bit s = true_symbol(ch, g) ^ flip;
    real value = (s ^ truth[ch].invert) ? -truth[ch].amplitude : truth[ch].amplitude;
    real phase = 0.15 * gauss();
    acc.p_i = ACC_W'($rtoi(value * $cos(phase) + truth[ch].noise * gauss()));
    acc.p_q = ACC_W'($rtoi(value * $sin(phase) + truth[ch].noise * gauss()));
    acc.e_i = ACC_W'($urandom_range(0, 1000));
    acc.h_i = acc.p_i >>> 1;
    cev.ev.payload = acc;
    cev.loop.coasted = coasted;
    cev.loop.phase_lock = !truth[ch].unlocked_ms.exists(ms);
    return cev;
  endfunction

  // Driver: the model judges each event as it is queued
  chain_event_t drive_queue[$];
  int gap_max = 3;

  // Phase that the testbench forces onto the next sync decision, -1 for none. Only the phase
  // held changes, the switch still names the best bin.
  int forced_phase = -1;

  task automatic push_event(chain_event_t cev);
    jsh_mtm_outcome outcome;
    int dropped = model.dropped_entries;
    outcome = model.take(cev);
    if (outcome.switched && outcome.switch_out.sync && forced_phase >= 0) begin
      model.channels[cev.ev.ch].phase = forced_phase;
      forced_phase = -1;
    end
    if (outcome.forwarded) begin
      expect_ev.push_back(cev);
      expect_ann.push_back(outcome.cev.mtm);
    end
    if (outcome.switched) expect_sym.push_back(outcome.switch_out);
    if (outcome.entry_valid && model.dropped_entries == dropped) begin
      expect_entry_epoch.push_back(int'(cev.ev.epoch - truth[int'(cev.ev.ch)].epoch_base));
      expect_entry_ch.push_back(int'(cev.ev.ch));
    end
    drive_queue.push_back(cev);
  endtask

  bit drive_pause = 1'b0;

  initial begin : driver
    forever begin
      @(negedge clk);
      if (!drive_pause && !in_valid && drive_queue.size() > 0 && $urandom_range(0, gap_max) == 0) begin
        in_ev = drive_queue.pop_front();
        in_valid = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      in_valid <= 1'b0;
    end
  end

  // Latency from the take to the offer, as the chapter gives it
  int take_cycle = 0;
  bit take_dump = 1'b0;
  bit out_valid_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      take_cycle = cycle;
      take_dump  = in_ev.ev.kind == EV_DUMP;
    end
    if (rst_n && out_valid && !out_valid_last && cycle - take_cycle != (take_dump ? 21 : 3)) begin
      fail($sformatf("event offered %0d cycles after its take", cycle - take_cycle));
    end
    out_valid_last = out_valid && !(out_valid && out_ready);
  end

  // Sink with backpressure
  int ready_percent = 100;

  always @(negedge clk) begin
    out_ready = ($urandom_range(1, 100) <= ready_percent);
  end

  // Output monitor
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expect_ev.size() == 0) begin
        fail($sformatf("unexpected event ch %0d kind %0d", out_ev.ev.ch, out_ev.ev.kind));
      end else begin
        automatic chain_event_t want = expect_ev.pop_front();
        automatic mtm_ann_t ann = expect_ann.pop_front();
        if (out_ev.ev !== want.ev || out_ev.loop !== want.loop) begin
          fail($sformatf(
               "event ch %0d kind %0d epoch %0d: fields differ (got ch %0d kind %0d epoch %0d)",
               want.ev.ch,
               want.ev.kind,
               want.ev.epoch,
               out_ev.ev.ch,
               out_ev.ev.kind,
               out_ev.ev.epoch
               ));
        end else if (out_ev.mtm !== ann) begin
          fail($sformatf(
               "ch %0d epoch %0d annotation %h, expected %h",
               want.ev.ch,
               want.ev.epoch,
               out_ev.mtm,
               ann
               ));
        end
        if (out_ev.mtm.string_epoch) begin
          string_samples[out_ev.ev.ch].push_back(longint'(out_ev.ev.sample));
          string_locks[out_ev.ev.ch].push_back(out_ev.mtm.string_lock);
          string_polarity[out_ev.ev.ch].push_back(out_ev.mtm.polarity);
        end
      end
    end
    if (rst_n && sym_valid) begin
      if (expect_sym.size() == 0) begin
        fail($sformatf("unexpected switch ch %0d", sym.ch));
      end else begin
        automatic sym_switch_t want = expect_sym.pop_front();
        if (sym !== want) fail($sformatf("switch %p, expected %p", sym, want));
        if (sym.sync) begin
          switches_seen[sym.ch]++;
          switch_phase[sym.ch] = int'((sym.epoch - truth[sym.ch].epoch_base + 1) % 10);
          if (switches_seen[sym.ch] == 1) first_switch_phase[sym.ch] = switch_phase[sym.ch];
          last_switch_epoch[sym.ch] = sym.epoch;
        end else begin
          returns_seen[sym.ch]++;
        end
      end
    end
  end

  int irq_total = 0;

  always @(posedge clk) begin
    if (rst_n && irq_overflow) irq_total++;
  end

  // FIFO reader
  bit reader_on = 1'b0;

  task automatic check_entry(logic [31:0] entry);
    if (entry[31] !== 1'b1) begin
      fail($sformatf("FIFO read %h without the valid bit", entry));
      return;
    end
    if (model.fifo.size() == 0) begin
      fail($sformatf("unexpected FIFO entry %h", entry));
    end else begin
      logic [31:0] want = model.fifo.pop_front();
      int epoch = expect_entry_epoch.pop_front();
      int ch = expect_entry_ch.pop_front();
      entries_seen++;
      if (entry !== want) fail($sformatf("FIFO entry %h, expected %h", entry, want));
      check_entry_truth(ch, epoch, entry);
    end
  endtask

  // Phase lock of every entry, then once polarity and pairing are settled the
  // entries must match the signal
  task automatic check_entry_truth(int ch, int epoch, logic [31:0] entry);
    int g = symbol_number(ch, epoch - 1);
    int position = string_position(ch, g);
    bit locked = 1'b1;
    for (int ms = epoch - 10; ms < epoch; ms++) if (truth[ch].unlocked_ms.exists(ms)) locked = 0;
    phase_lock_checked++;
    if (!entry[28]) phase_lock_clear++;
    if (entry[28] !== locked)
      fail($sformatf("ch %0d symbol %0d phase lock %0b, truth %0b", ch, g, entry[28], locked));
    if (epoch - 1 < truth[ch].false_until_ms + 10) return;
    if (!entry[27]) return;
    symbols_checked++;
    if (truth[ch].flip_symbol != g && entry[24] !== true_symbol(ch, g) && count_symbol_errors) begin
      symbol_errors++;
    end else if (truth[ch].flip_symbol != g && entry[24] !== true_symbol(ch, g)) begin
      fail($sformatf(
           "ch %0d symbol %0d at string position %0d reads %0b", ch, g, position, entry[24]));
    end
    if (entry[25] && position < DATA_SYMBOLS && !count_symbol_errors) begin
      bits_checked++;
      if (position % 2 != 1)
        fail($sformatf("ch %0d data bit ends at even position %0d", ch, position));
      else if (entry[26] !== data_bit(
              ch, (g + truth[ch].string_offset) / STRING_SYMBOLS, position / 2
          ))
        fail($sformatf("ch %0d data bit at position %0d wrong", ch, position));
    end
  endtask

  initial begin : reader
    logic [31:0] value;
    forever begin
      @(negedge clk);
      if (reader_on) begin
        reg_read(REG_MTM_FIFO, value);
        if (value != 0) check_entry(value);
      end
    end
  end

  task automatic drain_fifo();
    logic [31:0] value;
    do begin
      reg_read(REG_MTM_FIFO, value);
      if (value != 0) check_entry(value);
    end while (value != 0);
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      if (drive_queue.size() == 0 && !in_valid && !out_valid) quiet++;
      else quiet = 0;
    end
  endtask

  // Channel setup and stimulus
  task automatic setup_channel(int ch, int offset, int string_offset, real amplitude, real noise);
    truth[ch].offset = offset;
    truth[ch].string_offset = string_offset;
    truth[ch].alternate = 0;
    truth[ch].invert = 0;
    truth[ch].amplitude = amplitude;
    truth[ch].noise = noise;
    truth[ch].flip_symbol = -1;
    truth[ch].epoch = 0;
    truth[ch].profile = ch % NUM_PROFILES;
    truth[ch].base = longint'(ch) * 1000003;
    truth[ch].epoch_base = '0;
    truth[ch].false_offset = offset;
    truth[ch].false_until_ms = 0;
    truth[ch].unlocked_ms.delete();
    truth[ch].data.delete();
  endtask

  task automatic start_channel(int ch);
    truth[ch].generation = (truth[ch].generation + 1) % 256;
    truth[ch].epoch = 0;
    push_event(make_event(ch, EV_START));
  endtask

  task automatic stop_channel(int ch);
    chain_event_t cev = make_event(ch, EV_STOP);
    cev.ev.epoch  = '0;
    cev.ev.reason = STOP_HOST;
    push_event(cev);
  endtask

  task automatic run_ms(int channels[$], int ms, int coast_percent = 0);
    for (int step = 0; step < ms; step++) begin
      foreach (channels[i]) begin
        int ch = channels[i];
        int g;
        truth[ch].epoch++;
        g = symbol_number(ch, truth[ch].epoch - 1);
        push_event(make_dump(ch, g == truth[ch].flip_symbol, $urandom_range(1, 100) <= coast_percent
                   ));
        if ($urandom_range(0, 40) == 0) begin
          chain_event_t latch = make_event(ch, EV_LATCH);
          push_event(latch);
        end
      end
      while (drive_queue.size() > 64) @(posedge clk);
    end
  endtask

  // The symbol phase and string epochs of a channel against its truth
  function automatic int true_phase(int ch);
    return ((1 - truth[ch].offset) % 10 + 10) % 10;
  endfunction

  function automatic bit is_string_epoch(int ch, longint sample);
    longint k = (sample - truth[ch].base) / SAMPLES_PER_MS;
    int ms = int'(k) - 1;
    int g = symbol_number(ch, ms);
    if ((sample - truth[ch].base) % SAMPLES_PER_MS != 0) return 0;
    if ((ms + truth[ch].offset) % 10 != 9) return 0;
    return string_position(ch, g) == STRING_SYMBOLS - 1;
  endfunction

  task automatic check_strings(int ch, int min_count, int min_locked);
    int locked = 0;
    if (switches_seen[ch] == 0) fail($sformatf("ch %0d never reached symbol sync", ch));
    else if (switch_phase[ch] != true_phase(ch))
      fail($sformatf(
           "ch %0d switch names phase %0d, truth %0d", ch, switch_phase[ch], true_phase(ch)));
    for (int i = 0; i < string_samples[ch].size(); i++) begin
      if (!is_string_epoch(ch, string_samples[ch][i]))
        fail($sformatf("ch %0d false string epoch at sample %0d", ch, string_samples[ch][i]));
      if (string_locks[ch][i]) locked++;
    end
    if (string_samples[ch].size() < min_count)
      fail($sformatf(
           "ch %0d found %0d string epochs, expected at least %0d",
           ch,
           string_samples[ch].size(),
           min_count
           ));
    if (locked < min_locked)
      fail($sformatf(
           "ch %0d confirmed %0d string epochs, expected at least %0d", ch, locked, min_locked));
  endtask

  task automatic write_settings(int sync_min, int margin, int ratio, int tolerance, int miss);
    reg_write(REG_MTM_SYNC, {8'(ratio), 8'(margin), 16'(sync_min)});
    reg_write(REG_MTM_MARK, {20'd0, 4'(miss), 3'd0, 5'(tolerance)});
  endtask

  task automatic clear_results();
    foreach (switches_seen[c]) begin
      switches_seen[c] = 0;
      returns_seen[c]  = 0;
      string_samples[c].delete();
      string_locks[c].delete();
      string_polarity[c].delete();
    end
  endtask

  // Tests
  task automatic test_sync_min();
    int chans[$] = '{3};
    logic [31:0] value;
    write_settings(50, 0, 0, 3, 2);
    setup_channel(3, 4, 20, 5000.0, 0.0);
    start_channel(3);
    run_ms(chans, 50);
    wait_idle();
    if (switches_seen[3] != 0) fail("sync before the minimum count");
    run_ms(chans, 1);
    wait_idle();
    if (switches_seen[3] != 1) fail("no sync at the dump that reaches the minimum count");
    if (switch_phase[3] != true_phase(3)) fail("wrong phase at the minimum count");
    reg_read(REG_MTM_CH0 + 16'(4 * 3), value);
    if (value[0] !== 1'b1 || int'(value[7:4]) != true_phase(3))
      fail($sformatf("MTM_CH reads %h", value));
    stop_channel(3);
    wait_idle();

    // Reset settings need 200 compared dumps and a margin of 16
    write_settings(200, 16, 20, 3, 2);
    clear_results();
    setup_channel(5, 7, 0, 5000.0, 0.0);
    start_channel(5);
    chans = '{5};
    run_ms(chans, 200);
    wait_idle();
    if (switches_seen[5] != 0) fail("sync before 200 compared dumps");
    run_ms(chans, 150);
    wait_idle();
    if (switches_seen[5] != 1) fail("no sync after the reset minimum count");
    stop_channel(5);
    wait_idle();
    drain_fifo();
  endtask

  task automatic stop_reader();
    reader_on = 1'b0;
    repeat (20) @(posedge clk);
    drain_fifo();
  endtask

  task automatic run_strings(int chans[$], int ms);
    reader_on = 1'b1;
    run_ms(chans, ms);
    wait_idle();
    stop_reader();
  endtask

  task automatic test_meander_edge();
    int chans[$] = '{0, 1};
    write_settings(100, 16, 20, 3, 2);
    setup_channel(0, 3, 150, 4000.0, 900.0);
    setup_channel(1, 8, 60, 4000.0, 900.0);
    truth[0].alternate = 1;
    start_channel(0);
    start_channel(1);
    run_strings(chans, 6500);
    check_strings(0, 3, 2);
    check_strings(1, 3, 2);
    if (bits_checked < 200) fail($sformatf("only %0d data bits checked", bits_checked));
    stop_channel(0);
    stop_channel(1);
    wait_idle();
  endtask

  task automatic test_mark_flip(int tolerance);
    int chans[$] = '{2};
    int first_mark_symbol;
    write_settings(100, 16, 20, tolerance, 2);
    setup_channel(2, 5, 100, 4000.0, 600.0);
    // Flip symbol 12 of the first time mark the unit can see
    first_mark_symbol = (DATA_SYMBOLS - truth[2].string_offset) + 12;
    truth[2].flip_symbol = first_mark_symbol;
    start_channel(2);
    run_strings(chans, 5200);
    for (int i = 0; i < string_samples[2].size(); i++) begin
      if (!is_string_epoch(2, string_samples[2][i]))
        fail($sformatf("false string epoch at %0d", string_samples[2][i]));
    end
    if (tolerance > 0) begin
      if (string_samples[2].size() != 3 || !string_locks[2][1] || !string_locks[2][2])
        fail($sformatf(
             "tolerance %0d: %0d marks found, expected 3 with the last two locked",
             tolerance,
             string_samples[2].size()
             ));
    end else begin
      if (string_samples[2].size() != 2 || string_locks[2][0] || !string_locks[2][1])
        fail($sformatf(
             "tolerance 0: %0d marks found, expected 2 (flipped mark missed)",
             string_samples[2].size()
             ));
    end
    stop_channel(2);
    wait_idle();
  endtask

  task automatic test_polarity();
    int chans[$] = '{4};
    write_settings(100, 16, 20, 3, 2);
    setup_channel(4, 1, 30, 4000.0, 700.0);
    truth[4].invert = 1;
    start_channel(4);
    run_strings(chans, 4800);
    check_strings(4, 2, 1);
    for (int i = 0; i < string_polarity[4].size(); i++)
      if (string_polarity[4][i] !== 1'b1) fail("polarity not 1");
    if (symbols_checked < 100) fail($sformatf("only %0d symbols checked", symbols_checked));
    stop_channel(4);
    wait_idle();
  endtask

  task automatic test_restart();
    int chans[$] = '{6};
    chain_event_t stale;
    int old_gen;
    write_settings(100, 16, 20, 3, 2);
    setup_channel(6, 2, 120, 4000.0, 600.0);
    start_channel(6);
    reader_on = 1'b1;
    run_ms(chans, 3300);
    wait_idle();
    if (string_samples[6].size() < 2 || !string_locks[6][1])
      fail("no string lock before the restart");
    reader_on = 1'b0;
    repeat (20) @(posedge clk);
    drain_fifo();

    // Stop in mid-string, then dumps of the old run are stale
    old_gen = truth[6].generation;
    stop_channel(6);
    stale = make_dump(6, 0, 0);
    push_event(stale);
    start_channel(6);
    stale = make_dump(6, 0, 0);
    stale.ev.gen = gen_t'(old_gen);
    push_event(stale);
    stale.ev.kind = EV_LATCH;
    push_event(stale);
    stale.ev.kind = EV_STOP;
    push_event(stale);
    truth[6].offset = 6;
    truth[6].string_offset = 37;
    truth[6].base = truth[6].base + 7777;
    clear_results();
    reader_on = 1'b1;
    run_ms(chans, 4500);
    wait_idle();
    reader_on = 1'b0;
    repeat (20) @(posedge clk);
    drain_fifo();
    check_strings(6, 2, 1);

    // Events of a channel that never started are dropped
    stale = make_event(9, EV_DUMP);
    push_event(stale);
    wait_idle();
    stop_channel(6);
    wait_idle();
  endtask

  task automatic test_overflow();
    int chans[$];
    logic [31:0] value;
    reg_rsp_t rsp;
    int irq_start;
    int dropped;
    int dropped_start;
    write_settings(60, 8, 16, 3, 2);
    dropped_start = model.dropped_entries;
    for (int c = 0; c < 6; c++) begin
      setup_channel(c, c, 10 * c, 5000.0, 200.0);
      start_channel(c);
      chans.push_back(c);
    end
    wait_idle();

    // A setting is write-locked while channels run
    bus.write(REG_MTM_SYNC, 32'd1, rsp);
    if (!rsp.refused || rsp.rdata[3:0] != CMD_WRITE_LOCKED) fail("MTM_SYNC write not locked");

    irq_start = irq_total;
    run_ms(chans, 600);
    wait_idle();
    reg_read(REG_MTM_FIFO_STATUS, value);
    if (value[8:0] != 9'd256 || !value[16]) fail($sformatf("FIFO status %h after overflow", value));
    dropped = model.dropped_entries - dropped_start;
    if (irq_total - irq_start != dropped)
      fail($sformatf("%0d overflow pulses, model dropped %0d", irq_total - irq_start, dropped));
    if (dropped < 10) fail("overflow test did not overflow");
    reg_write(REG_MTM_FIFO_STATUS, 32'h0001_0000);
    reg_read(REG_MTM_FIFO_STATUS, value);
    if (value[16]) fail("overflow flag not cleared");
    drain_fifo();
    if (model.fifo.size() != 0) fail($sformatf("%0d entries missing", model.fifo.size()));
    reg_read(REG_MTM_FIFO_STATUS, value);
    if (value[8:0] != 0) fail("FIFO not empty after draining");
    foreach (chans[i]) stop_channel(chans[i]);
    wait_idle();
  endtask

  task automatic test_random();
    int chans[$];
    write_settings(80, 10, 18, 2, 2);
    for (int c = 0; c < NUM_CHANNELS && c < 12; c++) begin
      setup_channel(c, $urandom_range(0, 9), $urandom_range(0, 199), 3000.0,
                    200.0 + 200.0 * (c % 4));
      truth[c].invert = bit'(c % 3 == 1);
      start_channel(c);
      chans.push_back(c);
    end
    ready_percent = 60;
    gap_max = 6;
    reader_on = 1'b1;
    run_ms(chans, 1500, 2);
    // A LOST channel clears, a calibration channel stays passive
    begin
      chain_event_t cev;
      truth[2].epoch++;
      cev = make_dump(2, 0, 0);
      cev.loop.state = TRK_LOST;
      push_event(cev);
    end
    run_ms(chans, 2600, 2);
    wait_idle();
    reader_on = 1'b0;
    repeat (20) @(posedge clk);
    drain_fifo();
    foreach (chans[i]) begin
      int ch = chans[i];
      for (int j = 0; j < string_samples[ch].size(); j++) begin
        if (!is_string_epoch(ch, string_samples[ch][j]))
          fail($sformatf("ch %0d false string epoch", ch));
      end
      if (string_samples[ch].size() == 0) fail($sformatf("ch %0d found no string epoch", ch));
      stop_channel(ch);
    end
    wait_idle();
  endtask

  // Channel status fields
  task automatic expect_status(int ch, bit sync, int returns, bit cause);
    logic [31:0] value;
    reg_read(REG_MTM_CH0 + 16'(4 * ch), value);
    if (value[0] !== sync || int'(value[11:8]) != returns || value[12] !== cause)
      fail($sformatf(
           "ch %0d MTM_CH %h, expected sync %0b, %0d returns, cause %0b",
           ch,
           value,
           sync,
           returns,
           cause
           ));
  endtask

  // String epochs after the wrap must come in string lock
  task automatic check_locked_after(int ch, int wrap_ms);
    int after = 0;
    for (int i = 0; i < string_samples[ch].size(); i++) begin
      if ((string_samples[ch][i] - truth[ch].base) / SAMPLES_PER_MS <= wrap_ms) continue;
      after++;
      if (!string_locks[ch][i])
        fail($sformatf("ch %0d string epoch %0d after the wrap unlocked", ch, i));
    end
    if (after == 0) fail($sformatf("ch %0d: no string epoch after the wrap", ch));
  endtask

  // Epoch fields across 2^32: one channel syncs with its switch epoch past the
  // wrap, the other holds string lock across it
  task automatic test_epoch_wrap();
    int chans[$] = '{0, 1};
    write_settings(50, 0, 0, 3, 2);
    setup_channel(0, 3, 20, 4000.0, 600.0);
    setup_channel(1, 6, 100, 4000.0, 600.0);
    truth[0].epoch_base = 32'hFFFF_FFC9;
    truth[1].epoch_base = 32'hFFFF_F060;
    start_channel(0);
    start_channel(1);
    run_strings(chans, 7000);
    check_strings(0, 3, 1);
    check_strings(1, 3, 2);
    if (last_switch_epoch[0] >= truth[0].epoch_base)
      fail($sformatf("ch 0 switch epoch %0d lies before the wrap", last_switch_epoch[0]));
    check_locked_after(1, 4000);
    foreach (chans[i]) begin
      if (switches_seen[chans[i]] != 1 || returns_seen[chans[i]] != 0)
        fail($sformatf(
             "ch %0d: %0d syncs and %0d returns across the wrap",
             chans[i],
             switches_seen[chans[i]],
             returns_seen[chans[i]]
             ));
      expect_status(chans[i], 1'b1, 0, 1'b0);
      stop_channel(chans[i]);
    end
    wait_idle();
  endtask

  // A wrong decision forced by the signal: its first 400 ms carry the symbols
  // 5 ms off, so the unit syncs there, and the histogram must then give it up
  task automatic test_false_phase();
    int chans[$] = '{7};
    write_settings(100, 16, 20, 3, 2);
    setup_channel(7, 4, 0, 4000.0, 600.0);
    truth[7].false_offset   = 9;
    truth[7].false_until_ms = 400;
    start_channel(7);
    reader_on = 1'b1;
    run_ms(chans, 1500);
    wait_idle();
    if (first_switch_phase[7] != (1 - truth[7].false_offset + 10) % 10)
      fail($sformatf("first sync on phase %0d, not on the false phase", first_switch_phase[7]));
    if (returns_seen[7] != 1) fail($sformatf("%0d returns to bit sync", returns_seen[7]));
    expect_status(7, 1'b1, 1, 1'b0);
    run_ms(chans, 3500);
    wait_idle();
    stop_reader();
    check_strings(7, 2, 1);
    if (switches_seen[7] != 2 || returns_seen[7] != 1)
      fail($sformatf("%0d syncs and %0d returns", switches_seen[7], returns_seen[7]));
    stop_channel(7);
    wait_idle();
  endtask

  // A wrong decision forced onto the unit itself: the phase held at sync is
  // 5 ms off a signal that never changes, and the histogram must give it up
  logic [3:0] forced_sync_phase;

  task automatic test_forced_phase();
    int chans [$] = '{10};
    int wrong;
    write_settings(100, 16, 20, 3, 2);
    setup_channel(10, 3, 40, 4000.0, 600.0);
    wrong = (true_phase(10) + 5) % 10;
    forced_phase = wrong;
    forced_sync_phase = 4'(wrong);
    force dut.sync_phase = forced_sync_phase;
    start_channel(10);
    reader_on = 1'b1;
    while (switches_seen[10] == 0) run_ms(chans, 10);
    wait_idle();
    release dut.sync_phase;
    begin
      logic [31:0] value;
      reg_read(REG_MTM_CH0 + 16'(4 * 10), value);
      if (int'(value[7:4]) != wrong)
        fail($sformatf("MTM_CH %h does not hold the forced phase", value));
    end
    run_ms(chans, 4500);
    wait_idle();
    stop_reader();
    check_strings(10, 2, 1);
    if (switches_seen[10] != 2 || returns_seen[10] != 1)
      fail($sformatf("%0d syncs and %0d returns", switches_seen[10], returns_seen[10]));
    expect_status(10, 1'b1, 1, 1'b0);
    stop_channel(10);
    wait_idle();
  endtask

  // No time mark can match an all-ones pattern, so the string never locks and
  // the unit returns to bit sync after 1,000 symbols
  task automatic test_string_limit();
    int chans[$] = '{8};
    write_settings(100, 16, 20, 3, 2);
    reg_write(REG_MTM_PATTERN, 32'h3FFF_FFFF);
    setup_channel(8, 2, 50, 4000.0, 600.0);
    start_channel(8);
    reader_on = 1'b1;
    run_ms(chans, 10000);
    wait_idle();
    if (returns_seen[8] != 0) fail("return before 1,000 symbols");
    run_ms(chans, 1000);
    wait_idle();
    stop_reader();
    if (returns_seen[8] != 1 || switches_seen[8] != 2)
      fail($sformatf("%0d syncs and %0d returns", switches_seen[8], returns_seen[8]));
    if (switch_phase[8] != true_phase(8)) fail("resync on a wrong phase");
    if (string_samples[8].size() != 0) fail("string epoch with an all-ones pattern");
    expect_status(8, 1'b1, 1, 1'b1);
    stop_channel(8);
    wait_idle();
    reg_write(REG_MTM_PATTERN, 32'h3E37_5096);
  endtask

  // Phase lock comes at 800 ms and drops for single milliseconds later on
  task automatic test_phase_lock();
    int chans[$] = '{9};
    write_settings(100, 16, 20, 3, 2);
    setup_channel(9, 7, 60, 4000.0, 600.0);
    for (int ms = 0; ms < 800; ms++) truth[9].unlocked_ms[ms] = 1'b1;
    truth[9].unlocked_ms[1503] = 1'b1;
    truth[9].unlocked_ms[2000] = 1'b1;
    truth[9].unlocked_ms[2409] = 1'b1;
    start_channel(9);
    phase_lock_checked = 0;
    phase_lock_clear   = 0;
    run_strings(chans, 4000);
    check_strings(9, 2, 1);
    if (phase_lock_checked < 250 || phase_lock_clear < 50)
      fail($sformatf(
           "%0d entries, %0d of them without phase lock", phase_lock_checked, phase_lock_clear));
    stop_channel(9);
    wait_idle();
  endtask

  // Register window: reset values, field masks and answers outside the map
  task automatic expect_read(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] want);
    logic [31:0] value;
    reg_read(offset, value);
    if (value !== want) fail($sformatf("read %h = %h, expected %h", offset, value, want));
  endtask

  task automatic expect_error(input logic write, input logic [REG_ADDR_W-1:0] offset);
    reg_rsp_t rsp;
    bus.access(write, offset, 32'hFFFF_FFFF, rsp);
    if (!rsp.error || rsp.refused || rsp.rdata != 0)
      fail($sformatf(
           "%s %h: error %0b refused %0b data %h",
           write ? "write" : "read",
           offset,
           rsp.error,
           rsp.refused,
           rsp.rdata
           ));
  endtask

  task automatic test_regs();
    expect_read(REG_MTM_SYNC, 32'h1410_00C8);
    expect_read(REG_MTM_PATTERN, 32'h3E37_5096);
    expect_read(REG_MTM_MARK, 32'h0000_0203);
    expect_read(REG_MTM_COH, 32'h0000_AAAA);
    expect_read(REG_MTM_FIFO, 32'h0);
    expect_read(REG_MTM_FIFO_STATUS, 32'h0);
    expect_read(REG_MTM_CH0 + 16'(4 * (NUM_CHANNELS - 1)), 32'h0);
    reg_write(REG_MTM_PATTERN, 32'hFFFF_FFFF);
    expect_read(REG_MTM_PATTERN, 32'h3FFF_FFFF);
    reg_write(REG_MTM_MARK, 32'hFFFF_FFFF);
    expect_read(REG_MTM_MARK, 32'h0000_0F1F);
    reg_write(REG_MTM_COH, 32'hFFFF_5A21);
    expect_read(REG_MTM_COH, 32'h0000_5A21);
    reg_write(REG_MTM_SYNC, 32'h8765_4321);
    expect_read(REG_MTM_SYNC, 32'h8765_4321);
    reg_write(REG_MTM_PATTERN, 32'h3E37_5096);
    reg_write(REG_MTM_COH, 32'h0000_AAAA);
    write_settings(200, 16, 20, 3, 2);
    expect_error(1'b0, 16'h0018);
    expect_error(1'b0, 16'h00FC);
    expect_error(1'b1, REG_MTM_FIFO);
    expect_error(1'b1, REG_MTM_CH0);
    expect_error(1'b0, REG_MTM_CH0 + 16'(4 * NUM_CHANNELS));
    expect_error(1'b0, 16'h0200);
    expect_error(1'b0, 16'h03FC);
  endtask

  // Settings, FIFO status and every channel's status against the model
  task automatic expect_model_registers();
    expect_read(REG_MTM_SYNC, model.settings.sync);
    expect_read(REG_MTM_PATTERN, model.settings.pattern);
    expect_read(REG_MTM_MARK, model.settings.mark);
    expect_read(REG_MTM_COH, model.settings.coh);
    expect_read(REG_MTM_FIFO_STATUS, jsh_mtm_window::fifo_status(model));
    for (int ch = 0; ch < NUM_CHANNELS; ch++)
      expect_read(REG_MTM_CH0 + 16'(4 * ch), jsh_mtm_window::channel(model, ch));
  endtask

  // Core reset low at exactly one clock edge. The event on the input and those still queued are
  // lost with it, and the model starts again from its reset state. At the first edge out of
  // reset a start of channel 0 waits on the input and a read of MTM_SYNC on the bus.
  task automatic reset_one_edge();
    reg_rsp_t rsp;
    reader_on = 1'b0;
    bus.lock.get(1);
    drive_pause = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    model = new();
    expect_ev.delete();
    expect_ann.delete();
    expect_sym.delete();
    expect_entry_epoch.delete();
    expect_entry_ch.delete();
    drive_queue.delete();
    forced_phase = -1;
    @(negedge clk);
    rst_n = 1'b1;
    setup_channel(0, $urandom_range(0, 9), $urandom_range(0, 199), 4000.0, 600.0);
    start_channel(0);
    in_ev = drive_queue.pop_front();
    in_valid = 1'b1;
    bus.offer_now(1'b0, REG_MTM_SYNC, '0, 20, rsp);
    if (!rsp.valid || rsp.error || rsp.rdata !== 32'h1410_00C8)
      fail($sformatf("MTM_SYNC read in the first cycle after the reset: valid %0b error %0b data %h",
                     rsp.valid, rsp.error, rsp.rdata));
    bus.lock.put(1);
    drive_pause = 1'b0;
  endtask

  // Two resets of one edge with channels in string lock, events queued and in the unit, FIFO
  // entries unread and settings off their reset values. After each, the registers read as the
  // model has them, and four channels are run to string lock again with the reset settings.
  task automatic test_reset_one();
    int chans[$] = '{0, 1, 2, 3};
    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        write_settings(80, 10, 18, 2, 2);
        reg_write(REG_MTM_COH, 32'h0000_5A21);
        foreach (chans[i]) begin
          setup_channel(chans[i], $urandom_range(0, 9), $urandom_range(0, 199), 4000.0, 600.0);
          start_channel(chans[i]);
        end
      end
      reader_on = 1'b1;
      run_ms(chans, 3000);
      foreach (chans[i]) begin
        if (switches_seen[chans[i]] == 0)
          fail($sformatf("round %0d: ch %0d not in symbol sync before the reset", round, chans[i]));
      end
      reader_on = 1'b0;
      run_ms(chans, 40 + 30 * round);
      reset_one_edge();
      expect_model_registers();
      drain_fifo();
      clear_results();
      for (int i = 1; i < chans.size(); i++) begin
        setup_channel(chans[i], $urandom_range(0, 9), $urandom_range(0, 199), 4000.0, 600.0);
        start_channel(chans[i]);
      end
    end
    run_strings(chans, 5000);
    foreach (chans[i]) begin
      check_strings(chans[i], 2, 1);
      stop_channel(chans[i]);
    end
    wait_idle();
  endtask

  // Weak signals with the reset settings: C/N0 T = A^2 / (2 sigma^2) per ms
  task automatic test_weak();
    int chans[$];
    real cn0[4] = '{25.0, 30.0, 35.0, 45.0};
    int sync_ms[NUM_CHANNELS];
    int signal_ms = 12000;
    int returns = 0;
    void'($value$plusargs("WEAK_MS=%d", signal_ms));
    write_settings(200, 16, 20, 3, 2);
    count_symbol_errors = 1'b1;
    for (int c = 0; c < 4; c++) begin
      real snr = 10.0 ** (cn0[c] / 10.0) * 0.001;
      setup_channel(c, $urandom_range(0, 9), $urandom_range(0, 199), 1000.0 * $sqrt(2.0 * snr),
                    1000.0);
      truth[c].invert = bit'(c % 2);
      start_channel(c);
      chans.push_back(c);
      sync_ms[c] = -1;
    end
    reader_on = 1'b1;
    for (int ms = 0; ms < signal_ms; ms += 100) begin
      run_ms(chans, 100);
      foreach (chans[i]) if (sync_ms[i] < 0 && switches_seen[i] > 0) sync_ms[i] = ms + 100;
    end
    wait_idle();
    reader_on = 1'b0;
    repeat (20) @(posedge clk);
    drain_fifo();
    foreach (chans[i]) begin
      int locked = 0;
      for (int j = 0; j < string_locks[i].size(); j++) locked += string_locks[i][j];
      $display(
          "weak: %4.1f dB-Hz, sync within %0d ms, %0d string epochs, %0d confirmed, %0d returns",
          cn0[i], sync_ms[i], string_samples[i].size(), locked, returns_seen[i]);
      check_strings(i, 3, 2);
      returns += returns_seen[i];
      stop_channel(i);
    end
    wait_idle();

    // A true phase held on a clean string is never given up
    if (returns != 0) fail($sformatf("%0d returns to bit sync", returns));

    // Mostly from the 25 dB-Hz channel, where a 10 ms symbol errs with about 0.6%
    $display("weak: %0d symbol errors in %0d symbols under string lock", symbol_errors,
             symbols_checked);
    if (symbol_errors * 100 > symbols_checked) fail("more than 1% symbol errors");
    count_symbol_errors = 1'b0;
  endtask

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (test_name == "regs" || test_name == "all") test_regs();
    if (test_name == "sync_min" || test_name == "all") test_sync_min();
    if (test_name == "meander_edge" || test_name == "all") test_meander_edge();
    if (test_name == "mark_flip" || test_name == "all") begin
      clear_results();
      test_mark_flip(3);
      clear_results();
      test_mark_flip(0);
    end
    if (test_name == "polarity" || test_name == "all") begin
      clear_results();
      test_polarity();
    end
    if (test_name == "restart" || test_name == "all") begin
      clear_results();
      test_restart();
    end
    if (test_name == "overflow" || test_name == "all") begin
      clear_results();
      test_overflow();
    end
    if (test_name == "random" || test_name == "all") begin
      clear_results();
      test_random();
    end
    if (test_name == "epoch_wrap" || test_name == "all") begin
      clear_results();
      test_epoch_wrap();
    end
    if (test_name == "false_phase" || test_name == "all") begin
      clear_results();
      test_false_phase();
    end
    if (test_name == "forced_phase" || test_name == "all") begin
      clear_results();
      test_forced_phase();
    end
    if (test_name == "string_limit" || test_name == "all") begin
      clear_results();
      test_string_limit();
    end
    if (test_name == "phase_lock" || test_name == "all") begin
      clear_results();
      test_phase_lock();
    end
    if (test_name == "reset_one") begin
      clear_results();
      test_reset_one();
    end
    if (test_name == "weak") begin
      clear_results();
      test_weak();
    end
    wait_idle();
    if (expect_ev.size() != 0) fail($sformatf("%0d events never left", expect_ev.size()));
    if (expect_sym.size() != 0) fail($sformatf("%0d switches never sent", expect_sym.size()));
    if (model.fifo.size() != 0) fail($sformatf("%0d FIFO entries never read", model.fifo.size()));
    $display("%s: %0d FIFO entries, %0d symbols and %0d data bits checked against the signal",
             test_name, entries_seen, symbols_checked, bits_checked);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "meander");
    end
    $finish;
  end

endmodule
