// Unit testbench of the sample input, one scenario per +TEST= name
module tb;
  timeunit 1ps; timeprecision 1ps;

  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int CORE_PERIOD = 3000;
  localparam int ADDR_W = $clog2(RING_WORDS);
  localparam int WORDS_PER_BLOCK = BLOCK_SAMPLES / SAMPLES_PER_WORD;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam logic [15:0] BASE = WIN_INPUT;
  // ADC edges after the release of an ADC reset that drop their samples
  localparam int ADC_RESET_DROPS = 10;

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adc_clk = 1'b0;
  logic adc_rst_n = 1'b0;
  int   adc_period = 50_000;

  always #(CORE_PERIOD / 2) clk = ~clk;
  always #(adc_period / 2) adc_clk = ~adc_clk;

  // DUT
  logic                                  adc_valid;
  logic     [ADC_W-1:0]                  adc_i;
  logic     [ADC_W-1:0]                  adc_q;
  logic                                  adc_marker;
  jsh_reg_if reg_bus (.clk(clk));
  logic     [NUM_LANES-1:0]              rd_valid;
  logic     [NUM_LANES-1:0][ADDR_W-1:0]  rd_addr;
  logic     [NUM_LANES-1:0]              rd_ready;
  logic     [NUM_LANES-1:0]              rd_data_valid;
  logic     [NUM_LANES-1:0][RING_WORD_W-1:0] rd_data;
  block_t                                writer_block;
  sidx_t                                 sample_index;
  logic     [GEN_W-1:0]                  timebase_gen;
  logic                                  input_lost;
  logic                                  timebase_irq;
  logic                                  adc_in_reset;
  logic                                  tap_valid;
  sample_t                               tap_sample;
  sidx_t                                 tap_index;
  logic                                  marker_valid;
  sidx_t                                 marker_index;
  logic                                  cal_active = 1'b0;
  sidx_t                                 cal_start = '0;
  sidx_t                                 cal_end = '1;
  logic                                  notch_irq;
  logic                                  tap_notched;

  jsh_sample_in #(
      .BAND(0)
  ) dut (
      .i_adc_clk      (adc_clk),
      .i_adc_rst_n    (adc_rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cal_marker   (adc_marker),
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_bus.req),
      .o_reg_rsp      (reg_bus.rsp),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_ready     (rd_ready),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .o_writer_block (writer_block),
      .o_sample_index (sample_index),
      .o_timebase_gen (timebase_gen),
      .o_input_lost   (input_lost),
      .o_timebase_irq (timebase_irq),
      .o_adc_in_reset (adc_in_reset),
      .o_tap_valid    (tap_valid),
      .o_tap_sample   (tap_sample),
      .o_tap_index    (tap_index),
      .o_marker_valid (marker_valid),
      .o_marker_index (marker_index),
      .i_cal_active   (cal_active),
      .i_cal_start    (cal_start),
      .i_cal_end      (cal_end),
      .o_notch_irq    (notch_irq),
      .o_tap_notched  (tap_notched)
  );

  // Bookkeeping
  int errors = 0;
  longint cycle = 0;
  string test_name;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d core cycles", test_name, cycle);
      $fatal(1);
    end
  end

  // Reference formatter, written from the encoding table
  function automatic code_t format_model(input logic [3:0] raw, input int width, input int enc);
    int r;
    int sign;
    int magnitude;
    int x;
    int v;
    r = int'(raw) & ((1 << width) - 1);
    if (enc == 0) begin
      sign = (r >> (width - 1)) & 1;
      magnitude = r & ((1 << (width - 1)) - 1);
      v = (1 - 2 * sign) * (2 * magnitude + 1);
    end else if (enc == 2) begin
      x = r - (1 << (width - 1));
      v = 2 * x + 1;
    end else begin
      x = (r >= (1 << (width - 1))) ? r - (1 << width) : r;
      v = 2 * x + 1;
    end
    return code_t'((v - 1) / 2);
  endfunction

  function automatic sample_t format_sample(input logic [7:0] raw, input int width, input int enc);
    sample_t s;
    s.i = format_model(raw[3:0], width, enc);
    s.q = format_model(raw[7:4], width, enc);
    return s;
  endfunction

  function automatic logic [7:0] pattern(input longint n, input bit counter);
    logic [31:0] h;
    if (counter) return n[7:0];
    h = 32'(n) * 32'h9E37_79B1;
    return h[23:16] ^ h[7:0];
  endfunction

  // ADC stimulus and log
  bit adc_enable = 1'b0;
  int adc_valid_pct = 100;
  bit adc_counter = 1'b0;
  int adc_marker_every = 61;
  longint adc_n = 0;
  longint adc_time_log[$];
  logic [7:0] adc_raw_log[$];
  bit adc_marker_log[$];
  int adc_epoch_log[$];
  int adc_epoch = 0;
  longint first_after_release[$];
  bit adc_list_mode = 1'b0;
  logic [7:0] adc_list[$];
  bit adc_release_seen = 1'b0;

  always @(posedge adc_clk) begin
    bit drive;
    logic [7:0] raw;
    drive = adc_enable && (int'($urandom_range(99)) < adc_valid_pct);
    if (adc_list_mode) drive = adc_enable && (adc_list.size() > 0);
    if (drive) begin
      raw = adc_list_mode ? adc_list.pop_front() : pattern(adc_n, adc_counter);
      adc_valid <= 1'b1;
      adc_i <= raw[3:0];
      adc_q <= raw[7:4];
      adc_marker <= (adc_marker_every > 0) && (adc_n % adc_marker_every == 0);
      adc_time_log.push_back($time);
      adc_raw_log.push_back(raw);
      adc_marker_log.push_back((adc_marker_every > 0) && (adc_n % adc_marker_every == 0));
      adc_epoch_log.push_back(adc_epoch);
      if (adc_release_seen) begin
        first_after_release.push_back(adc_n);
        adc_release_seen = 1'b0;
      end
      adc_n++;
    end else begin
      adc_valid <= 1'b0;
      adc_marker <= 1'b0;
      adc_i <= 'x;
      adc_q <= 'x;
    end
  end

  // Format history: the setting each tapped sample was formatted with
  longint ctrl_time_log[$];
  int ctrl_width_log[$];
  int ctrl_enc_log[$];

  function automatic void ctrl_applies(input longint when, input int width, input int enc);
    ctrl_time_log.push_back(when);
    ctrl_width_log.push_back(width);
    ctrl_enc_log.push_back(enc);
  endfunction

  function automatic void ctrl_at(input longint when, output int width, output int enc);
    width = 2;
    enc = 0;
    foreach (ctrl_time_log[k]) begin
      if (ctrl_time_log[k] < when) begin
        width = ctrl_width_log[k];
        enc = ctrl_enc_log[k];
      end
    end
  endfunction

  // Tap log and ring model
  typedef struct {
    longint index;
    sample_t value;
  } written_t;

  longint tap_index_log[$];
  sample_t tap_value_log[$];
  longint tap_time_log[$];
  bit tap_marker_log[$];
  bit marker_pending[longint];
  longint last_marker = -1;
  longint last_tapped = -1;
  int tap_core_epoch_log[$];
  written_t ring_history[RING_SAMPLES][$];
  int core_epoch = 0;
  longint core_release_time[$];
  longint adc_reset_times[$];
  longint adc_release_times[$];

  longint lost_pulses = 0;
  longint gen_steps = 0;
  longint break_count = 0;
  longint clean_taps = RING_SAMPLES;
  longint clean_before = RING_SAMPLES;
  longint last_index = 0;
  block_t last_block = '0;
  logic [GEN_W-1:0] last_gen = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tap_valid) begin
        int pos;
        tap_index_log.push_back(longint'(tap_index));
        tap_value_log.push_back(tap_sample);
        tap_time_log.push_back($time);
        tap_marker_log.push_back(marker_pending.exists(longint'(tap_index)));
        marker_pending.delete(longint'(tap_index));
        last_tapped = longint'(tap_index);
        tap_core_epoch_log.push_back(core_epoch);
        pos = int'(tap_index % RING_SAMPLES);
        ring_history[pos].push_back('{index: longint'(tap_index), value: tap_sample});
        if (ring_history[pos].size() > 3) void'(ring_history[pos].pop_front());
      end

      // The marker leaves at the format stage, ahead of its tapped sample
      if (marker_valid) begin
        if (longint'(marker_index) <= last_marker)
          fail($sformatf("marker index %0d after marker %0d", marker_index, last_marker));
        if (longint'(marker_index) <= last_tapped)
          fail($sformatf("marker index %0d already tapped", marker_index));
        marker_pending[longint'(marker_index)] = 1'b1;
        last_marker = longint'(marker_index);
      end
      if (timebase_irq != (timebase_gen != last_gen))
        fail("time-base interrupt differs from a generation step");
      if (timebase_gen != last_gen) begin
        if (!input_lost) fail("generation moved without INPUT_LOST");
        gen_steps += longint'(GEN_W'(timebase_gen - last_gen));
      end

      // A report or ADC reset is a break when a whole ring of samples came
      // before it, counted up to the cycle ahead of the event
      if (input_lost) begin
        lost_pulses++;
        if (clean_before >= RING_SAMPLES) break_count++;
        clean_taps = 0;
      end
      clean_before = clean_taps;
      if (tap_valid && clean_taps < RING_SAMPLES) clean_taps++;
      if (longint'(sample_index) < last_index) fail("sample index moved back");
      if (writer_block < last_block) fail("writer block moved back");
      if (writer_block > block_of(sample_index)) fail("writer block ahead of the sample index");
      last_index = longint'(sample_index);
      last_block = writer_block;
      last_gen = timebase_gen;
    end else begin
      last_index = 0;
      last_block = '0;
      last_gen = '0;
      clean_taps = RING_SAMPLES;
      clean_before = RING_SAMPLES;
    end
  end

  // Register access, one at a time, driven from the rising edge. The input window answers
  // exactly two cycles after the request.
  jsh_reg_driver bus = new(reg_bus, BASE);

  task automatic reg_access_any(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                                output reg_rsp_t rsp);
    bus.access(write, REG_ADDR_W'(offset), wdata, rsp);
    if (!rsp.valid) fail($sformatf("no response at offset 0x%02x", offset));
    else if (bus.latency != 2) fail($sformatf("response after %0d cycles", bus.latency));
  endtask

  task automatic reg_access(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    reg_rsp_t rsp;
    reg_access_any(write, offset, wdata, rsp);
    rdata = rsp.rdata;
    error = rsp.error;
    if (rsp.refused) fail("input window refused an access");
  endtask

  // A notch commit write and its result code, 0 when taken
  task automatic notch_commit(input logic [3:0] expected, input string what);
    reg_rsp_t rsp;
    reg_access_any(1'b1, REG_NOTCH_COMMIT[7:0], 32'h1, rsp);
    if (rsp.error) fail($sformatf("%s: commit answered an error", what));
    if (rsp.refused != (expected != 0) || (rsp.refused && rsp.rdata[3:0] != expected))
      fail($sformatf("%s: refused %0b with code %0d, expected code %0d", what, rsp.refused,
                     rsp.rdata[3:0], expected));
  endtask

  task automatic reg_write(input logic [7:0] offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write to 0x%02x returned an error", offset));
  endtask

  task automatic reg_read(input logic [7:0] offset, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, offset, '0, rdata, error);
    if (error) fail($sformatf("read of 0x%02x returned an error", offset));
  endtask

  task automatic reg_expect(input logic [7:0] offset, input logic [31:0] expected, input string what);
    logic [31:0] rdata;
    reg_read(offset, rdata);
    if (rdata !== expected) fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, rdata, expected));
  endtask

  task automatic set_format(input int width, input int enc);
    reg_write(REG_IN_CTRL[7:0], 32'((enc << 2) | (width - 1)));
    ctrl_applies($time, width, enc);
  endtask

  // Lanes. Each reads complete blocks at full rate and checks latency, the
  // one-frame bound and the contents against the tapped samples.
  bit lanes_enable = 1'b0;
  bit lane_hold_after_reset = 1'b0;
  longint lane_accepted[NUM_LANES];
  longint lane_active_cycles[NUM_LANES];
  longint lane_checked_words = 0;
  longint lane_checked_samples = 0;
  longint lane_skipped_words = 0;
  int lane_max_wait = 0;

  typedef struct {
    longint accept_cycle;
    logic [RING_WORD_W-1:0] expected;
    logic [SAMPLES_PER_WORD-1:0] known;
    bit check;
  } pending_t;

  function automatic void expected_word(input int addr, input block_t block_now,
                                        output logic [RING_WORD_W-1:0] word,
                                        output logic [SAMPLES_PER_WORD-1:0] known);
    longint limit;
    limit = longint'(block_now) * BLOCK_SAMPLES;
    word = '0;
    known = '0;
    for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
      int pos;
      pos = addr * SAMPLES_PER_WORD + j;
      for (int k = 0; k < ring_history[pos].size(); k++) begin
        if (ring_history[pos][k].index < limit) begin
          word[SAMPLE_W*j+:SAMPLE_W] = ring_history[pos][k].value;
          known[j] = 1'b1;
        end
      end
    end
  endfunction

  function automatic longint pick_block(input block_t block_now);
    longint low;
    low = (longint'(block_now) > RING_BLOCKS - 1) ? longint'(block_now) - (RING_BLOCKS - 1) : 0;
    return low + longint'($urandom_range(int'(longint'(block_now) - 1 - low)));
  endfunction

  // The ports stay closed in the first cycle after a core reset
  bit core_open = 1'b0;
  always @(posedge clk) core_open <= rst_n;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    pending_t pending[$];
    int waited = 0;
    int next_word = 0;
    longint request_block = 0;
    bit started = 1'b0;

    always @(posedge clk) begin
      if (!rst_n) begin
        pending.delete();
        waited = 0;
        if (!lane_hold_after_reset) rd_valid[lane] <= 1'b0;
      end else begin
        // Returning data
        if (rd_data_valid[lane]) begin
          if (pending.size() == 0) begin
            fail($sformatf("lane %0d: data without a request", lane));
          end else begin
            pending_t p;
            p = pending.pop_front();
            if (cycle != p.accept_cycle + RING_RD_LATENCY)
              fail($sformatf("lane %0d: data %0d cycles after acceptance", lane, cycle - p.accept_cycle));
            if (p.check) begin
              lane_checked_words++;
              for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
                if (p.known[j]) begin
                  lane_checked_samples++;
                  if (rd_data[lane][SAMPLE_W*j+:SAMPLE_W] !== p.expected[SAMPLE_W*j+:SAMPLE_W])
                    fail($sformatf("lane %0d: position %0d read 0x%02x, expected 0x%02x", lane, j,
                                   rd_data[lane][SAMPLE_W*j+:SAMPLE_W],
                                   p.expected[SAMPLE_W*j+:SAMPLE_W]));
                end
              end
            end
          end
        end
        if (pending.size() > 0 && cycle > pending[0].accept_cycle + RING_RD_LATENCY)
          fail($sformatf("lane %0d: data missing", lane));

        // Request handshake
        if (rd_valid[lane]) begin
          lane_active_cycles[lane]++;
          if (rd_ready[lane]) begin
            pending_t p;
            p.accept_cycle = cycle;
            p.check = (longint'(writer_block) <= request_block + RING_BLOCKS - 1) &&
                      (longint'(writer_block) > request_block);
            expected_word(int'(rd_addr[lane]), writer_block, p.expected, p.known);
            if (!p.check) lane_skipped_words++;
            pending.push_back(p);
            lane_accepted[lane]++;
            if (waited > lane_max_wait) lane_max_wait = waited;
            if (waited > 7) fail($sformatf("lane %0d waited %0d cycles", lane, waited));
            waited = 0;
            rd_valid[lane] <= 1'b0;
          end else if (core_open) begin
            waited++;
          end
        end

        // Next request: the following word while it stays in a complete
        // block, otherwise a random word of a complete block
        if (lanes_enable && writer_block > 0 && (!rd_valid[lane] || rd_ready[lane])) begin
          int word;
          longint block;
          word = next_word + 1;
          block = request_block + ((word % WORDS_PER_BLOCK == 0) ? 1 : 0);
          if (!started || block >= longint'(writer_block) ||
              block + RING_BLOCKS - 1 < longint'(writer_block)) begin
            block = pick_block(writer_block);
            word = int'((block % RING_BLOCKS) * WORDS_PER_BLOCK) +
                   int'($urandom_range(WORDS_PER_BLOCK - 1));
          end
          word = word % RING_WORDS;
          started = 1'b1;
          next_word = word;
          request_block = block;
          rd_valid[lane] <= 1'b1;
          rd_addr[lane] <= ADDR_W'(word);
        end else if (rd_valid[lane] && rd_ready[lane]) begin
          rd_valid[lane] <= 1'b0;
        end
      end
    end
  end

  // Stream checks, run after the traffic has drained
  typedef struct {
    longint n;
    bit found;
  } match_t;

  function automatic bit sample_matches(input int k, input longint n);
    int width;
    int enc;
    if (n < 0 || n >= adc_raw_log.size()) return 1'b0;
    if (adc_time_log[n] >= tap_time_log[k]) return 1'b0;
    ctrl_at(tap_time_log[k], width, enc);
    return format_sample(adc_raw_log[n], width, enc) == tap_value_log[k];
  endfunction

  // Offset of the segment starting at tap k: the ADC sample n that tap k
  // came from, chosen as the only candidate that explains the most samples
  function automatic longint find_segment(input int k, input longint n_low);
    longint best_n = -1;
    int best_run = -1;
    bit tie = 1'b0;
    longint n_high;
    n_high = n_low;
    while (n_high < adc_time_log.size() && adc_time_log[n_high] < tap_time_log[k]) n_high++;
    for (longint n = n_low; n < n_high; n++) begin
      int run = 0;
      for (int j = k; j < tap_index_log.size() && run < 96; j++) begin
        if (tap_core_epoch_log[j] != tap_core_epoch_log[k]) break;
        if (!sample_matches(j, n + tap_index_log[j] - tap_index_log[k])) break;
        run++;
      end
      if (run > best_run) begin
        best_run = run;
        best_n = n;
        tie = 1'b0;
      end else if (run == best_run) begin
        tie = 1'b1;
      end
    end
    if (best_run < 1) begin
      fail($sformatf("tap %0d (index %0d) matches no ADC sample", k, tap_index_log[k]));
      return -1;
    end
    if (tie && best_run < 96 && (k + best_run) < tap_index_log.size())
      fail($sformatf("tap %0d: ambiguous source sample", k));
    return best_n;
  endfunction

  // A sample driven at a release time is taken, if at all, on the first edge
  // that reads the reset high, so the first one taken after the reset must be
  // the first driven ADC_RESET_DROPS periods after the release
  function automatic void check_first_after_release(input longint n_new);
    longint release_time;
    longint first_time;
    longint expected;
    release_time = -1;
    foreach (adc_release_times[r]) begin
      if (adc_release_times[r] <= adc_time_log[n_new]) release_time = adc_release_times[r];
    end
    if (release_time < 0) begin
      fail($sformatf("ADC sample %0d starts a segment before any ADC reset ended", n_new));
      return;
    end
    first_time = release_time + longint'(ADC_RESET_DROPS) * adc_period;
    expected = n_new;
    while (expected > 0 && adc_time_log[expected-1] >= first_time) expected--;
    while (expected < adc_time_log.size() && adc_time_log[expected] < first_time) expected++;
    if (n_new != expected)
      fail($sformatf("ADC sample %0d taken first after the release at %0t, expected %0d", n_new,
                     release_time, expected));
  endfunction

  int segments_after_adc_reset = 0;
  longint gap_events = 0;
  longint gap_samples = 0;

  task automatic check_stream();
    longint n_prev = -1;
    longint offset = 0;
    int epoch = -1;
    gap_events = 0;
    gap_samples = 0;
    segments_after_adc_reset = 0;
    for (int k = 0; k < tap_index_log.size(); k++) begin
      longint n;
      if (tap_core_epoch_log[k] != epoch) begin
        // New core epoch: the index starts at zero, and the first sample
        // was offered after the core reset ended
        longint n_low;
        epoch = tap_core_epoch_log[k];
        if (tap_index_log[k] != 0) fail($sformatf("first index after reset is %0d", tap_index_log[k]));
        n_low = n_prev + 1;
        if (epoch > 0) begin
          while (n_low < adc_time_log.size() &&
                 adc_time_log[n_low] < core_release_time[epoch-1]) n_low++;
        end
        n = find_segment(k, n_low);
        if (n < 0) return;
        offset = n - tap_index_log[k];
        n_prev = n;
        continue;
      end

      n = offset + tap_index_log[k];
      if (tap_index_log[k] != tap_index_log[k-1] + 1) begin
        gap_events++;
        gap_samples += tap_index_log[k] - tap_index_log[k-1] - 1;
      end
      if (!sample_matches(k, n)) begin
        // Only an ADC reset may move the offset, and the index then goes on
        // by one
        longint n_new;
        n_new = find_segment(k, n_prev + 1);
        if (n_new < 0) return;
        if (adc_epoch_log[n_new] == adc_epoch_log[n_prev])
          fail($sformatf("tap %0d (index %0d) is ADC sample %0d, expected %0d", k,
                         tap_index_log[k], n_new, n));
        if (tap_index_log[k] != tap_index_log[k-1] + 1)
          fail($sformatf("index jumped across an ADC reset at tap %0d", k));
        foreach (first_after_release[r])
          if (first_after_release[r] == n_new)
            fail($sformatf("sample offered in the first cycle after an ADC reset was taken"));
        check_first_after_release(n_new);
        segments_after_adc_reset++;
        n = n_new;
        offset = n - tap_index_log[k];
      end
      if (n <= n_prev) fail($sformatf("tap %0d went back in ADC order", k));
      if (tap_marker_log[k] != adc_marker_log[n])
        fail($sformatf("marker of tap %0d is %0b, ADC sample %0d had %0b", k, tap_marker_log[k], n,
                       adc_marker_log[n]));
      n_prev = n;
    end
  endtask

  // Helpers
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_taps(input longint count);
    longint target;
    target = tap_index_log.size() + count;
    while (tap_index_log.size() < target) @(posedge clk);
  endtask

  task automatic drain();
    adc_enable = 1'b0;
    wait_cycles(400);
  endtask

  task automatic core_reset(input int length, input bit hold_lane);
    int release_edge;
    lane_hold_after_reset = hold_lane;
    @(posedge clk);
    rst_n <= 1'b0;
    core_epoch++;
    marker_pending.delete();
    last_marker = -1;
    last_tapped = -1;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    core_release_time.push_back($time);
    ctrl_applies($time, 2, 0);
  endtask

  task automatic adc_reset(input int length);
    @(posedge adc_clk);
    adc_rst_n <= 1'b0;
    adc_reset_times.push_back($time);
    repeat (length) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    adc_release_times.push_back($time);
    adc_epoch++;
    adc_release_seen = 1'b1;
  endtask

  task automatic check_time_base(input longint adc_resets);
    logic [31:0] status;
    logic [31:0] dropped;
    reg_read(REG_IN_STATUS[7:0], status);
    reg_read(REG_IN_DROPPED[7:0], dropped);
    if (lost_pulses != gap_events + adc_resets)
      fail($sformatf("%0d INPUT_LOST pulses for %0d gaps and %0d ADC resets", lost_pulses,
                     gap_events, adc_resets));
    if (gen_steps != break_count)
      fail($sformatf("generation stepped %0d times for %0d breaks", gen_steps, break_count));
    if (break_count == 0 && gap_events + adc_resets > 0) fail("no event started a break");
    if (status[15:8] != 8'(break_count)) fail("IN_STATUS generation field");
    if (status[0] != (gap_events > 0)) fail("sticky overrun flag");
    if (longint'(dropped) != gap_samples)
      fail($sformatf("IN_DROPPED %0d, index gaps add to %0d", dropped, gap_samples));
    $display("  %0d taps, %0d gaps of %0d samples, %0d ADC reset segments, %0d breaks, %0d ring words checked (%0d samples), %0d skipped",
             tap_index_log.size(), gap_events, gap_samples, segments_after_adc_reset, break_count,
             lane_checked_words, lane_checked_samples, lane_skipped_words);
  endtask

  task automatic start_up(input int period);
    adc_period = period;
    bus.drive_on_falling = 0;
    bus.timeout_cycles = 101;
    rd_valid = '0;
    rd_addr = '0;
    adc_valid = 1'b0;
    adc_marker = 1'b0;
    adc_i = '0;
    adc_q = '0;
    repeat (4) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);
    while (adc_in_reset) @(posedge clk);
    repeat (10) @(posedge adc_clk);
  endtask

  // Scenarios
  task automatic run_format();
    sample_t expected[$];
    adc_list_mode = 1'b1;
    adc_marker_every = 0;
    for (int width = 1; width <= 4; width++) begin
      for (int enc = 0; enc < 4; enc++) begin
        set_format(width, enc);
        for (int raw = 0; raw < 256; raw++) begin
          adc_list.push_back(8'(raw));
          expected.push_back(format_sample(8'(raw), width, enc));
        end
        adc_enable = 1'b1;
        while (adc_list.size() > 0) @(posedge clk);
        drain();
      end
    end

    // The blanker's delay line keeps the last samples until later ones push them out
    for (int k = 0; k < BLANK_DELAY; k++) adc_list.push_back(8'h00);
    adc_enable = 1'b1;
    wait_taps(expected.size() - tap_index_log.size());
    drain();
    foreach (expected[n]) begin
      if (tap_index_log[n] != longint'(n)) fail($sformatf("tap %0d has index %0d", n, tap_index_log[n]));
      else if (tap_value_log[n] != expected[n])
        fail($sformatf("sample %0d (width %0d, encoding %0d, raw 0x%02x): code 0x%02x, expected 0x%02x",
                       n, 1 + n / 1024, (n / 256) % 4, n % 256, tap_value_log[n], expected[n]));
    end

    // Spot values from the encoding table
    if (format_model(4'b0000, 1, 0) != 0 || format_model(4'b0000, 1, 2) != -1 ||
        format_model(4'b0111, 4, 0) != 7 || format_model(4'b1111, 4, 0) != -8 ||
        format_model(4'b0000, 4, 2) != -8)
      fail("reference formatter disagrees with the encoding table");
    $display("  %0d formatted samples compared", tap_index_log.size());
  endtask

  task automatic run_regs();
    logic [31:0] rdata;
    bit error;
    logic [7:0] unmapped[10] = '{8'h04, 8'h1C, 8'h58, 8'h5C, 8'h62, 8'h74, 8'h7C, 8'hC0, 8'hFC, 8'h02};
    reg_expect(REG_IN_CTRL[7:0], 32'h1, "IN_CTRL reset");
    reg_expect(REG_IN_STATUS[7:0], 32'h0, "IN_STATUS reset");
    reg_expect(REG_IN_DROPPED[7:0], 32'h0, "IN_DROPPED reset");
    reg_expect(REG_IN_AGC_WINDOW[7:0], 32'd65536, "IN_AGC_WINDOW reset");
    reg_expect(REG_IN_INDEX_LO[7:0], 32'h0, "IN_INDEX_LO reset");
    reg_expect(REG_IN_INDEX_HI[7:0], 32'h0, "IN_INDEX_HI reset");
    for (int bin = 0; bin < 4; bin++) begin
      reg_expect(8'(REG_IN_AGC_I0 + 4 * bin), 32'h0, "AGC I reset");
      reg_expect(8'(REG_IN_AGC_Q0 + 4 * bin), 32'h0, "AGC Q reset");
    end
    reg_expect(REG_NOTCH_GAIN[7:0], 32'd256, "NOTCH_GAIN reset");
    reg_expect(REG_NOTCH_AT_LO[7:0], 32'h0, "NOTCH_AT_LO reset");
    reg_expect(REG_NOTCH_AT_HI[7:0], 32'h0, "NOTCH_AT_HI reset");
    reg_expect(REG_NOTCH_COMMIT[7:0], 32'h0, "NOTCH_COMMIT reads 0");
    reg_expect(REG_NOTCH_STATUS[7:0], 32'h0, "NOTCH_STATUS reset");
    reg_expect(REG_NOTCH_SATURATED[7:0], 32'h0, "NOTCH_SATURATED reset");
    for (int section = 0; section < NOTCH_SECTIONS; section++) begin
      logic [7:0] base = 8'(REG_NOTCH_CTRL0 + section * NOTCH_SECTION_STRIDE);
      reg_expect(base, 32'h80C0_0350, "NOTCH_CTRL reset");
      for (int k = 1; k < 5; k++) reg_expect(8'(base + 4 * k), 32'h0, "notch section reset");
    end

    // Unmapped offsets and other windows
    foreach (unmapped[k]) begin
      reg_access(1'b0, unmapped[k], '0, rdata, error);
      if (!error || rdata != 0) fail($sformatf("read of unmapped 0x%02x", unmapped[k]));
      reg_access(1'b1, unmapped[k], 32'hFFFF_FFFF, rdata, error);
      if (!error) fail($sformatf("write of unmapped 0x%02x", unmapped[k]));
    end
    bus.lock.get(1);
    reg_bus.req <= '{valid: 1'b1, write: 1'b0, addr: WIN_INPUT + INPUT_BAND_STRIDE, wdata: '0};
    @(posedge clk);
    @(posedge clk);
    if (!reg_bus.rsp.valid || !reg_bus.rsp.error) fail("access to the other band's window");
    reg_bus.req <= '0;
    @(posedge clk);
    bus.lock.put(1);

    // Fields, clamps and read-only registers
    reg_write(REG_IN_CTRL[7:0], 32'hFFFF_FFFF);
    reg_expect(REG_IN_CTRL[7:0], 32'hF, "IN_CTRL fields");
    reg_write(REG_IN_AGC_WINDOW[7:0], 32'd100);
    reg_expect(REG_IN_AGC_WINDOW[7:0], 32'd256, "AGC window below the minimum");
    reg_write(REG_IN_AGC_WINDOW[7:0], 32'd0);
    reg_expect(REG_IN_AGC_WINDOW[7:0], 32'd256, "AGC window of zero");
    reg_write(REG_IN_AGC_WINDOW[7:0], 32'd257);
    reg_expect(REG_IN_AGC_WINDOW[7:0], 32'd257, "AGC window");
    reg_write(REG_IN_DROPPED[7:0], 32'h1234);
    reg_expect(REG_IN_DROPPED[7:0], 32'h0, "IN_DROPPED ignores writes");
    reg_write(REG_IN_STATUS[7:0], 32'hFFFF_FFFF);
    reg_expect(REG_IN_STATUS[7:0], 32'h0, "IN_STATUS ignores read-only fields");
    reg_write(REG_NOTCH_CTRL0[7:0], 32'h0);
    reg_expect(REG_NOTCH_CTRL0[7:0], 32'h0080_0020, "NOTCH_CTRL clamps K and L");
    reg_write(8'(REG_NOTCH_CTRL0 + NOTCH_SECTION_STRIDE), 32'hFFFF_FFFF);
    reg_expect(8'(REG_NOTCH_CTRL0 + NOTCH_SECTION_STRIDE), 32'hFFF1_1FF3, "NOTCH_CTRL fields");
    reg_write(REG_NOTCH_GAIN[7:0], 32'hFFFF_FFFF);
    reg_expect(REG_NOTCH_GAIN[7:0], 32'hFFF, "NOTCH_GAIN field");
    reg_write(REG_NOTCH_AT_HI[7:0], 32'hFFFF_FFFF);
    reg_expect(REG_NOTCH_AT_HI[7:0], 32'hFFFF, "NOTCH_AT_HI field");
    reg_write(REG_NOTCH_W0[7:0], 32'h1234);
    reg_expect(REG_NOTCH_W0[7:0], 32'h0, "NOTCH_W ignores writes");
    reg_write(REG_NOTCH_CTRL0[7:0], 32'h80C0_0350);
    reg_write(8'(REG_NOTCH_CTRL0 + NOTCH_SECTION_STRIDE), 32'h80C0_0350);
    reg_write(REG_NOTCH_GAIN[7:0], 32'd256);

    // Index registers follow the traffic
    set_format(2, 0);
    adc_counter = 1'b1;
    adc_enable = 1'b1;
    wait_taps(300);
    drain();
    // The last samples stay in the blanker's delay line
    reg_expect(REG_IN_INDEX_LO[7:0], 32'(tap_index_log.size() + BLANK_DELAY), "IN_INDEX_LO after traffic");
    reg_expect(REG_IN_INDEX_HI[7:0], 32'h0, "IN_INDEX_HI after traffic");
    if (sample_index != sidx_t'(tap_index_log.size() + BLANK_DELAY)) fail("o_sample_index after traffic");

    // Notch commits: late, taken, busy while pending, taken at its sample
    reg_write(REG_NOTCH_AT_HI[7:0], 32'h0);
    reg_write(REG_NOTCH_AT_LO[7:0], 32'(tap_index_log.size() - 1));
    notch_commit(CMD_COMMIT_LATE, "commit below IN_INDEX");
    reg_expect(REG_NOTCH_STATUS[7:0], 32'h0, "no commit pending after a late one");
    reg_write(REG_NOTCH_AT_LO[7:0], 32'(tap_index_log.size() + 100));
    notch_commit(CMD_OK, "commit ahead of IN_INDEX");
    reg_expect(REG_NOTCH_STATUS[7:0], 32'h1, "commit pending");
    notch_commit(CMD_BUSY, "second commit while pending");
    adc_enable = 1'b1;
    wait_taps(200);
    drain();
    reg_expect(REG_NOTCH_STATUS[7:0], 32'h0, "commit taken at its sample");
    reg_expect(REG_NOTCH_SATURATED[7:0], 32'h0, "nothing requantized with the sections off");
  endtask

  task automatic run_ratio(input int phases, input int samples);
    set_format(4, 1);
    adc_counter = 1'b0;
    lanes_enable = 1'b1;
    for (int phase = 0; phase < phases; phase++) begin
      adc_period = 25_000 + 1000 * int'($urandom_range(100));
      adc_valid_pct = 80 + int'($urandom_range(20));
      $display("  phase %0d: ADC period %0d ps, %0d%% valid", phase, adc_period, adc_valid_pct);
      adc_enable = 1'b1;
      wait_taps(samples);
    end
    drain();
    check_stream();
    check_time_base(0);
    if (gap_events != 0) fail("overrun at a normal sample rate");
  endtask

  task automatic run_overrun();
    logic [31:0] status;
    set_format(4, 1);
    lanes_enable = 1'b1;
    adc_period = 25_000;
    adc_enable = 1'b1;
    wait_taps(RING_SAMPLES + 600);
    $display("  ADC clock at 500 MHz");
    adc_period = 2000;
    wait_taps(6000);

    // A second overrun after a whole ring of clean samples is a new break, and a
    // third one a little later belongs to it
    adc_period = 25_000;
    wait_taps(RING_SAMPLES + 300);
    adc_period = 2000;
    wait_taps(100);
    adc_period = 25_000;
    wait_taps(600);
    adc_period = 2000;
    wait_taps(100);
    adc_period = 25_000;
    wait_taps(1500);
    drain();
    check_stream();
    check_time_base(0);
    if (gap_events == 0) fail("the FIFO never overran");
    if (break_count != 2) fail($sformatf("%0d breaks in three overruns, expected 2", break_count));
    reg_write(REG_IN_STATUS[7:0], 32'h1);
    reg_read(REG_IN_STATUS[7:0], status);
    if (status[0]) fail("overrun flag survived its clear");
    if (status[15:8] != 8'(break_count)) fail("generation changed by the clear");
  endtask

  task automatic run_adc_reset();
    logic [31:0] status;
    set_format(4, 1);
    lanes_enable = 1'b1;
    adc_period = 25_000 + 1000 * int'($urandom_range(50));
    adc_enable = 1'b1;
    for (int round = 0; round < 3; round++) begin
      wait_taps(700 + $urandom_range(300));
      if (round == 1) begin
        fork
          adc_reset(60);
          begin
            wait_cycles(300);
            reg_read(REG_IN_STATUS[7:0], status);
            if (!status[1]) fail("IN_STATUS does not show the ADC reset");
            if (!adc_in_reset) fail("o_adc_in_reset low during an ADC reset");
          end
        join
      end else begin
        adc_reset(1 + $urandom_range(round == 0 ? 0 : 20));
      end
    end
    wait_taps(800);
    drain();
    reg_read(REG_IN_STATUS[7:0], status);
    if (status[1]) fail("IN_STATUS still shows the ADC reset");
    check_stream();
    check_time_base(3);
    if (segments_after_adc_reset != 3)
      fail($sformatf("%0d resynchronisations for 3 ADC resets", segments_after_adc_reset));
  endtask

  // A length of 0 draws 5 to 44 cycles; a reset of one cycle is low at
  // exactly one clock edge
  task automatic run_core_reset(input int length);
    logic [31:0] rdata;
    set_format(4, 1);
    lanes_enable = 1'b1;
    adc_period = 25_000 + 1000 * int'($urandom_range(25));
    adc_enable = 1'b1;
    wait_taps(1200);
    reg_write(REG_IN_AGC_WINDOW[7:0], 32'd300);

    // Reset in mid-traffic, with a register read and a lane read waiting in
    // the first cycle after it ends
    lanes_enable = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    core_epoch++;
    marker_pending.delete();
    last_marker = -1;
    last_tapped = -1;
    repeat ((length > 0) ? length : 5 + $urandom_range(40)) @(posedge clk);
    rst_n <= 1'b1;
    core_release_time.push_back($time);
    ctrl_applies($time, 2, 0);
    bus.lock.get(1);
    reg_bus.req <= '{valid: 1'b1, write: 1'b0, addr: BASE + REG_IN_AGC_WINDOW, wdata: '0};
    rd_valid[0] <= 1'b1;
    rd_addr[0] <= '0;
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      @(posedge clk);
      if (edge_count == 1 && rd_ready[0]) fail("lane read accepted in the first cycle after reset");
      if (edge_count < 3 && reg_bus.rsp.valid) fail("register answered in or just after reset");
      if (edge_count == 3) begin
        if (!reg_bus.rsp.valid) fail("register response missing after reset");
        else if (reg_bus.rsp.rdata != 32'd65536) fail("AGC window not reset by the core reset");
      end
    end
    reg_bus.req <= '0;
    bus.lock.put(1);
    while (!rd_ready[0]) @(posedge clk);
    rd_valid[0] <= 1'b0;
    lanes_enable = 1'b1;

    // The lane read may be taken in the very cycle of the register response,
    // and the bus wants valid low for a cycle before the next request
    @(posedge clk);

    set_format(4, 1);
    reg_expect(REG_IN_STATUS[7:0], 32'h0, "IN_STATUS after core reset");
    wait_taps(1500);
    drain();
    check_stream();
    if (lost_pulses != 0) fail("INPUT_LOST after a core reset alone");
    reg_expect(REG_IN_DROPPED[7:0], 32'h0, "IN_DROPPED after core reset");
    reg_read(REG_IN_INDEX_LO[7:0], rdata);
    $display("  %0d taps, index after reset %0d, %0d ring words checked", tap_index_log.size(), rdata,
             lane_checked_words);
  endtask

  task automatic run_lanes();
    longint start_cycle;
    adc_period = 25_000;
    set_format(4, 1);
    adc_enable = 1'b1;
    wait_taps(2 * BLOCK_SAMPLES);
    lanes_enable = 1'b1;
    foreach (lane_accepted[lane]) begin
      lane_accepted[lane] = 0;
      lane_active_cycles[lane] = 0;
    end
    start_cycle = cycle;
    wait_taps(RING_SAMPLES + 1000);
    lanes_enable = 1'b0;
    drain();
    foreach (lane_accepted[lane]) begin
      if (lane_accepted[lane] * 8 < lane_active_cycles[lane])
        fail($sformatf("lane %0d got %0d words in %0d cycles", lane, lane_accepted[lane],
                       lane_active_cycles[lane]));
      $display("  lane %0d: %0d words in %0d cycles", lane, lane_accepted[lane], cycle - start_cycle);
    end
    $display("  longest wait %0d cycles", lane_max_wait);
    check_stream();
  endtask

  task automatic run_agc();
    int window;
    int width;
    int enc;
    int first;
    width = 1 + $urandom_range(3);
    enc = $urandom_range(2);
    window = 256 + $urandom_range(700);
    adc_period = 25_000;
    adc_counter = 1'b0;
    adc_marker_every = 0;
    reg_write(REG_IN_AGC_WINDOW[7:0], 32'(window));
    set_format(width, enc);
    $display("  window %0d, width %0d, encoding %0d", window, width, enc);
    first = tap_index_log.size();
    if (first != 0) fail("samples before the AGC run");
    adc_enable = 1'b1;
    for (int round = 1; round <= 4; round++) begin
      longint counts[2][4];
      wait_taps(window);
      wait_cycles(6);
      foreach (counts[c, bin]) counts[c][bin] = 0;
      for (int k = (round - 1) * window; k < round * window; k++) begin
        for (int c = 0; c < 2; c++) begin
          int v;
          int m;
          int bin;
          v = 2 * int'(c == 0 ? tap_value_log[k].i : tap_value_log[k].q) + 1;
          m = ((v < 0 ? -v : v) - 1) / 2;
          bin = (m == 0) ? 0 : (m == 1) ? 1 : (m <= 3) ? 2 : 3;
          counts[c][bin]++;
        end
      end
      for (int bin = 0; bin < 4; bin++) begin
        reg_expect(8'(REG_IN_AGC_I0 + 4 * bin), 32'(counts[0][bin]),
                   $sformatf("window %0d I bin %0d", round, bin));
        reg_expect(8'(REG_IN_AGC_Q0 + 4 * bin), 32'(counts[1][bin]),
                   $sformatf("window %0d Q bin %0d", round, bin));
      end
    end
    drain();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ratio";
    start_up(50_000);
    ctrl_applies(0, 2, 0);
    case (test_name)
      "format": run_format();
      "regs": run_regs();
      "ratio": run_ratio(4, 1500);
      "overrun": run_overrun();
      "adc_reset": run_adc_reset();
      "core_reset": run_core_reset(0);
      "core_reset_one": run_core_reset(1);
      "lanes": run_lanes();
      "agc": run_agc();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
