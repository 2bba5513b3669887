// Measurement unit: records against a model of the record layouts, TICs,
// drops, the ring writer under stalls and errors, wrap and 4 KB splits
module tb_meas;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int SAMPLE_CYCLES = 3;
  localparam int CHAIN_WAIT_LIMIT = 40;
  localparam int TIC_INDEX_SLACK = 8;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h12_3456_7FC0;
  localparam int RING_BYTES = 3072 + 192;
  localparam logic [31:0] TIC_PERIOD = 32'd4352 + 32'd311;
  localparam int PTR_W_TB = 22;
  localparam int WRITER_LAG = 32;
  localparam int RING_BYTES_MIN = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jsh_reg_if reg_bus (.clk(clk));
  jsh_wsrc_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic cev_valid = 1'b0;
  chain_event_t cev = '0;
  logic cev_ready;
  logic released_valid;
  ch_t released_ch;
  sidx_t [NUM_BANDS-1:0] sample_index = '0;
  block_t [NUM_BANDS-1:0] writer_block;
  logic [NUM_BANDS-1:0][GEN_W-1:0] timebase_gen = '0;
  tic_next_t [NUM_BANDS-1:0] tic_next;
  logic [NUM_BANDS-1:0] tap_valid = '0;
  sidx_t [NUM_BANDS-1:0] tap_index = '0;
  logic [NUM_BANDS-1:0] tap_flag = '0;
  logic [NUM_BANDS-1:0] tap_notched = '0;
  logic [NUM_BANDS-1:0][TIC_NUM_W-1:0] tic_count;
  logic [NUM_BANDS-1:0] tic_enabled;
  bias_req_t bias_req;
  bias_rsp_t bias_rsp = '0;
  logic irq_drop;
  logic irq_axi_error;
  logic irq_threshold;

  jsh_meas dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_reg_req          (reg_bus.req),
      .o_reg_rsp          (reg_bus.rsp),
      .i_cev_valid        (cev_valid),
      .i_cev              (cev),
      .o_cev_ready        (cev_ready),
      .o_released_valid   (released_valid),
      .o_released_ch      (released_ch),
      .i_sample_index     (sample_index),
      .i_writer_block     (writer_block),
      .i_tap_valid        (tap_valid),
      .i_tap_index        (tap_index),
      .i_tap_notched      (tap_notched),
      .i_tap_flag         (tap_flag),
      .i_timebase_gen     (timebase_gen),
      .o_tic_next         (tic_next),
      .o_tic_count        (tic_count),
      .o_tic_enabled      (tic_enabled),
      .o_bias_req         (bias_req),
      .i_bias_rsp         (bias_rsp),
      .o_aw_valid         (axi.aw_valid),
      .o_aw               (axi.aw),
      .i_aw_ready         (axi.aw_ready),
      .o_w_valid          (axi.w_valid),
      .o_w_data           (axi.w_data),
      .o_w_last           (axi.w_last),
      .i_w_ready          (axi.w_ready),
      .i_b_valid          (axi.b_valid),
      .i_b_resp           (axi.b_resp),
      .o_irq_rec_drop     (irq_drop),
      .o_irq_rec_axi_error(irq_axi_error),
      .o_irq_rec_threshold(irq_threshold)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("FAIL: stopped after %0d errors", errors);
      $fatal(1, "meas");
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Register bus
  jsh_reg_driver bus = new(reg_bus, WIN_MEAS);

  task automatic reg_write_status(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] wdata,
                                  output bit accepted);
    reg_rsp_t rsp;
    bus.write(offset, wdata, rsp);
    accepted = !rsp.error && !rsp.refused;
    if (!accepted)
      fail($sformatf(
           "write %h = %h: error %0b refused %0b code %0d",
           offset,
           wdata,
           rsp.error,
           rsp.refused,
           rsp.rdata[3:0]
           ));
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] wdata);
    bit accepted;
    reg_write_status(offset, wdata, accepted);
  endtask

  task automatic reg_write_refused(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] wdata,
                                   input cmd_result_e code);
    reg_rsp_t rsp;
    bus.write(offset, wdata, rsp);
    if (!rsp.refused || rsp.error || rsp.rdata[3:0] != code) begin
      fail($sformatf(
           "write %h = %h: refused %0b code %0d, expected code %0d",
           offset,
           wdata,
           rsp.refused,
           rsp.rdata[3:0],
           code
           ));
    end
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] offset, output logic [31:0] rdata);
    reg_rsp_t rsp;
    bus.read(offset, rdata, rsp);
    if (rsp.error) fail($sformatf("read %h: error", offset));
  endtask

  // Time base: one sample every few cycles per band, jumps on request. The
  // writer block trails the index by the blanker's delay line, or by more for
  // the bases behind the tap.
  int jump_request[NUM_BANDS];
  int writer_lag[NUM_BANDS];
  bit index_hold = 1'b0;
  longint index_history_low[longint];
  longint index_history_high[longint];

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_index <= '0;
    end else begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (jump_request[band] != 0) begin
          sample_index[band] <= sample_index[band] + SAMPLE_IDX_W'(jump_request[band]);
          jump_request[band] = 0;
        end else if (!index_hold && cycle % (SAMPLE_CYCLES + band) == 0) begin
          sample_index[band] <= sample_index[band] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      writer_block[band] = (sample_index[band] < SAMPLE_IDX_W'(writer_lag[band])) ? '0 :
          block_of(sample_index[band] - SAMPLE_IDX_W'(writer_lag[band]));
    end
  end

  // Pairs of band indices seen in one cycle, for the TIC header check
  always @(negedge clk) begin
    longint index0;
    longint index1;
    index0 = longint'(sample_index[0]);
    index1 = (NUM_BANDS > 1) ? longint'(sample_index[NUM_BANDS-1]) : 0;
    if (!index_history_low.exists(index0)) begin
      index_history_low[index0] = index1;
    end
    index_history_high[index0] = index1;
  end

  // Bias table stand-in: answers the request of the previous cycle
  function automatic bias_rsp_t bias_of(input bias_req_t request);
    bias_rsp_t answer;
    logic [31:0] hash;
    hash = (32'(request.tic) * 32'h9E37_79B1) ^ (32'(request.slot) << 20) ^ (32'(request.band) << 28);
    answer.code_bias = BIAS_W'(hash[15:0]);
    answer.carr_bias = BIAS_W'(hash[31:16]);
    if (request.tic % 5 == 0) answer.code_bias = 16'sh8000;
    if (request.tic % 5 == 1) answer.code_bias = 16'sh7FFF;
    if (request.tic % 7 == 0) answer.carr_bias = 16'sh8000;
    answer.table_tic = request.tic - (request.tic % 3);
    return answer;
  endfunction

  always @(posedge clk) bias_rsp <= bias_of(bias_req);

  // Record model
  typedef logic [REC_W-1:0] record_t[$];

  logic [2:0] model_ctrl = '0;

  function automatic logic [REC_W-1:0] header_of(input logic [7:0] rtype, input logic [7:0] ch,
                                                 input int len, input logic [3:0] flags,
                                                 input logic [7:0] tbgen);
    return {rtype, ch, 4'(len), flags, tbgen, 32'd0};
  endfunction

  function automatic logic [REC_W-1:0] pair(input logic [ACC_W-1:0] i_part,
                                            input logic [ACC_W-1:0] q_part);
    return {32'($signed(i_part)), 32'($signed(q_part))};
  endfunction

  // Position epoch x 511 + chip + fraction, in units of 2^-32 chip, with the
  // epoch taken modulo 2^23 as the record holds it
  function automatic logic [63:0] corrected_code(input logic [31:0] epoch, input logic [8:0] chip,
                                                 input logic [31:0] frac,
                                                 input logic signed [15:0] bias);
    localparam logic signed [127:0] EPOCH_UNITS = 128'sd511 << 32;
    localparam logic signed [127:0] WRAP = EPOCH_UNITS << 23;
    logic signed [127:0] position;
    logic signed [127:0] remainder;
    logic [22:0] epoch_out;
    position = $signed({105'd0, epoch[22:0]}) * EPOCH_UNITS + ($signed({119'd0, chip}) <<< 32) +
        $signed({96'd0, frac});
    position = position - ($signed(128'(bias)) <<< 16);
    if (position < 0) position = position + WRAP;
    if (position >= WRAP) position = position - WRAP;
    epoch_out = 23'(position / EPOCH_UNITS);
    remainder = position % EPOCH_UNITS;
    return {epoch_out, 9'(remainder >>> 32), 32'(remainder)};
  endfunction

  function automatic void record_of_event(input chain_event_t event_in, output record_t record);
    latch_payload_t latch;
    corr_acc_t acc;
    bias_req_t request;
    bias_rsp_t bias;
    logic [3:0] flags;
    logic [7:0] tbgen;
    int blanked;
    record = {};
    if (!model_ctrl[0]) return;
    latch = latch_payload_t'(event_in.ev.payload[$bits(latch_payload_t)-1:0]);
    acc = corr_acc_t'(event_in.ev.payload);
    tbgen = timebase_gen[(NUM_BANDS>1)?int'(event_in.ev.band) : 0];
    flags = '0;
    flags[REC_FLAG_BAND] = event_in.ev.band;
    case (event_in.ev.kind)
      EV_LATCH: begin
        request.band = event_in.ev.band;
        request.slot = event_in.ev.slot;
        request.tic = latch.tic;
        bias = bias_of(request);
        flags[REC_FLAG_COASTED] = event_in.loop.coasted;
        flags[REC_FLAG_BLANKED] = event_in.loop.blanked;
        flags[REC_FLAG_NOTCH] = expected_notch;
        record.push_back(header_of(REC_MEAS, 8'(event_in.ev.ch), 8, flags, tbgen));
        record.push_back({
                         latch.tic,
                         event_in.loop.cn0,
                         event_in.ev.gen,
                         event_in.ev.slot,
                         event_in.loop.state,
                         event_in.loop.phase_lock,
                         event_in.loop.code_lock
                         });
        record.push_back({latch.carr_cycles, latch.carr_frac});
        record.push_back({latch.epoch[22:0], latch.chip, latch.code_frac});
        record.push_back({latch.words.carr_word, latch.words.code_word});
        record.push_back({bias.table_tic, bias.code_bias, bias.carr_bias});
        record.push_back({latch.carr_cycles, latch.carr_frac} - (64'($signed(bias.carr_bias
                         )) << 16));
        record.push_back(corrected_code(latch.epoch, latch.chip, latch.code_frac, bias.code_bias));
      end
      EV_DUMP: begin
        if (!model_ctrl[1]) return;
        flags[REC_FLAG_COASTED] = event_in.loop.coasted;
        flags[REC_FLAG_BLANKED] = event_in.loop.blanked;
        blanked = int'(event_in.ev.blank.first_blanked) + int'(event_in.ev.blank.second_blanked);
        if (blanked > 65535) blanked = 65535;
        record.push_back(header_of(REC_DUMP, 8'(event_in.ev.ch), 8, flags, tbgen));
        record.push_back({event_in.ev.epoch, 16'(blanked), event_in.ev.gen, 8'd0});
        record.push_back({16'd0, event_in.ev.sample});
        record.push_back(pair(acc.e_i, acc.e_q));
        record.push_back(pair(acc.p_i, acc.p_q));
        record.push_back(pair(acc.l_i, acc.l_q));
        record.push_back(pair(acc.n_i, acc.n_q));
        record.push_back(pair(acc.h_i, acc.h_q));
      end
      default: begin
        if (!model_ctrl[2]) return;
        flags[REC_FLAG_START] = (event_in.ev.kind == EV_START);
        record.push_back(header_of(REC_STATUS, 8'(event_in.ev.ch), 2, flags, tbgen));
        record.push_back({event_in.ev.reason, 12'd0, event_in.ev.sample});
      end
    endcase
  endfunction

  // Expected streams: event records in chain order, TIC records per band
  record_t expected_events[$];
  typedef struct {
    int id;
    longint low;
  } tic_t;
  tic_t expected_tics[NUM_BANDS][$];

  // TIC model. A sequence passes a TIC when the index is above its sample in
  // a cycle with TIC_CTRL set, as o_tic_enabled shows it. Every sequence
  // enabled and every TIC passed since the reset is kept, so that the count
  // and the lane view can be checked across clears and restarts.
  typedef struct {
    longint num;
    longint sample;
    int sequence_number;
    int pass_cycle;
    int tap_cycle;
    int count_cycle;
    longint count_index;
    int header_cycle;
    logic [MAX_BANDS-1:0][GEN_W-1:0] gens;
  } passed_tic_t;

  bit model_tic_enable[NUM_BANDS];
  longint model_tic_base[NUM_BANDS];
  longint model_tic_period[NUM_BANDS];
  longint model_tic_num[NUM_BANDS];
  longint model_last_tic[NUM_BANDS];
  longint sequence_base[NUM_BANDS][$];
  longint sequence_period[NUM_BANDS][$];
  longint sequence_passed[NUM_BANDS][$];
  passed_tic_t passed_tics[NUM_BANDS][$];
  bit tic_jump_window[NUM_BANDS];
  bit tic_check[NUM_BANDS];

  // Counting: TICs are counted in pass order. The count of a new sequence is
  // not compared until a few cycles after its enable.
  int first_uncounted[NUM_BANDS];
  int first_untapped[NUM_BANDS];
  int first_in_view[NUM_BANDS];
  int late_reported[NUM_BANDS];
  longint count_shown[NUM_BANDS];
  bit count_hold[NUM_BANDS];
  int enabled_cycle[NUM_BANDS];
  int enable_mismatch[NUM_BANDS];

  // Tap: every sample written comes out again TAP_LAG samples behind the
  // index, at most one every SAMPLE_CYCLES cycles, with a random blank flag.
  // Samples that an index jump passes are never written, so they are never
  // tapped. The flagged tapped indices are kept for the word 5 check.
  localparam int TAP_LAG = 33;
  localparam int TAP_LAG_STEP = 7;

  longint tap_queue[NUM_BANDS][$];
  longint flagged_taps[NUM_BANDS][$];
  longint tap_high[NUM_BANDS];

  // Tap held back, so that a TIC header waits for its count, then let go at
  // one sample a cycle until it is back at its lag
  bit tap_hold[NUM_BANDS];
  bit tap_catch_up[NUM_BANDS];

  // Samples flagged whatever the draw, from flag_from up to flag_to
  longint flag_from[NUM_BANDS];
  longint flag_to[NUM_BANDS];

  // Notch flag of the tapped samples: 0, or while a pattern is on, a change
  // at notch_edge, kept by index for the record check
  bit notch_on[NUM_BANDS];
  longint notch_edge[NUM_BANDS];
  bit notch_invert[NUM_BANDS];
  bit notch_of_tap[NUM_BANDS][longint];
  sidx_t index_seen[NUM_BANDS];
  int tap_wait[NUM_BANDS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        index_seen[band] = '0;
        tap_wait[band]   = 0;
        tap_high[band]   = -1;
        tap_queue[band].delete();
      end
      tap_valid <= '0;
    end else begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (sample_index[band] == index_seen[band] + 1'b1)
          tap_queue[band].push_back(longint'(index_seen[band]));
        index_seen[band] = sample_index[band];
        tap_valid[band] <= 1'b0;
        if (tap_wait[band] > 0) tap_wait[band]--;
        if (tap_wait[band] == 0 && !tap_hold[band] && !(tap_queue[band].size() > 0 &&
            tap_queue[band][0] + TAP_LAG + TAP_LAG_STEP * band < longint'(sample_index[band])))
          tap_catch_up[band] = 1'b0;
        if (tap_wait[band] == 0 && !tap_hold[band] && tap_queue[band].size() > 0 &&
            tap_queue[band][0] + TAP_LAG + TAP_LAG_STEP * band < longint'(sample_index[band])) begin
          longint index;
          bit flag;
          bit notched;
          index = tap_queue[band].pop_front();
          flag = ($urandom % 3) == 0 || (index >= flag_from[band] && index < flag_to[band]);
          notched = notch_on[band] && ((index >= notch_edge[band]) ^ notch_invert[band]);
          tap_valid[band] <= 1'b1;
          tap_index[band] <= SAMPLE_IDX_W'(index);
          tap_flag[band] <= flag;
          tap_notched[band] <= notched;
          if (flag) flagged_taps[band].push_back(index);
          if (notch_on[band]) notch_of_tap[band][index] = notched;
          tap_wait[band] = tap_catch_up[band] ? 1 : SAMPLE_CYCLES;
          tap_high[band] = index;
          mark_tapped(band);
        end
      end
    end
  end

  // Flagged tapped samples from the band's previous TIC sample, of this
  // sequence or the one before a restart (from the reset for the first), up to
  // this one, this one excluded. Records come in TIC order, so the samples
  // below the previous TIC are dropped as we go.
  function automatic logic [BLANK_TOTAL_W-1:0] blanked_of_tic(input int band, input longint low,
                                                              input longint high);
    longint count;
    while (flagged_taps[band].size() > 0 && flagged_taps[band][0] < low)
    void'(flagged_taps[band].pop_front());
    count = 0;
    while (count < flagged_taps[band].size() && flagged_taps[band][count] < high) count++;
    return BLANK_TOTAL_W'(count);
  endfunction

  // Marks the passed TICs whose sample the tap has reached
  function automatic void mark_tapped(input int band);
    while (first_untapped[band] < passed_tics[band].size() &&
           passed_tics[band][first_untapped[band]].sample <= tap_high[band]) begin
      passed_tics[band][first_untapped[band]].tap_cycle = cycle;
      first_untapped[band]++;
    end
  endfunction

  function automatic void pass_tic(input int band);
    passed_tic_t passed;
    tic_t tic;
    passed.num = model_tic_num[band];
    passed.sample = model_tic_base[band] + model_tic_num[band] * model_tic_period[band];
    passed.sequence_number = sequence_base[band].size() - 1;
    passed.pass_cycle = cycle;
    passed.tap_cycle = -1;
    passed.count_cycle = -1;
    passed.count_index = -1;
    passed.header_cycle = -1;
    passed.gens = '0;
    tic.id = passed_tics[band].size();
    tic.low = model_last_tic[band];
    passed_tics[band].push_back(passed);
    mark_tapped(band);
    if (model_ctrl[0]) expected_tics[band].push_back(tic);
    sequence_passed[band][passed.sequence_number]++;
    model_last_tic[band] = passed.sample;
    model_tic_num[band]++;
  endfunction

  // TIC outputs: the count follows the passes, and the lane view shows every
  // TIC that a lane may still latch. A TIC is counted within TIC_COUNT_LAG
  // cycles of its pass once the header slot is free, and the header of the
  // TIC before frees it within HEADER_SLACK cycles of its count and of the
  // tap reaching its sample, whatever the former is busy with.
  localparam int TIC_COUNT_LAG = 5;
  localparam int HEADER_SLACK = CHAIN_WAIT_LIMIT;
  localparam int VIEW_DELAY = 2;
  localparam int ENABLE_LAG = 4;

  sidx_t index_delayed[NUM_BANDS];
  sidx_t index_before[NUM_BANDS];
  int view_checks[NUM_BANDS];
  int views_with_two[NUM_BANDS];
  bit view_missing[NUM_BANDS][int];
  bit view_extra[NUM_BANDS][longint];
  int counts_waited[NUM_BANDS];

  // The generator registers the block of the index and then the view, so the
  // view checked at an edge was formed from the index of two edges earlier
  always @(posedge clk) begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      index_delayed[band] <= sample_index[band];
      index_before[band]  <= index_delayed[band];
    end
  end

  function automatic void observe_count(input int band);
    longint shown;
    shown = longint'(tic_count[band]);
    if (shown < count_shown[band]) begin
      fail($sformatf("band %0d: TIC_COUNT fell from %0d to %0d", band, count_shown[band], shown));
      count_shown[band] = shown;
    end
    while (count_shown[band] < shown) begin
      int id;
      id = first_uncounted[band];
      if (id >= passed_tics[band].size() || passed_tics[band][id].sequence_number != sequence_base[band].size() - 1) begin
        fail($sformatf(
             "band %0d: TIC_COUNT %0d above the %0d TICs the sequence passed",
             band,
             shown,
             model_tic_num[band]
             ));
        count_shown[band] = shown;
        break;
      end
      passed_tics[band][id].count_cycle = cycle;
      passed_tics[band][id].count_index = longint'(sample_index[band]);
      for (int other = 0; other < NUM_BANDS; other++)
        passed_tics[band][id].gens[other] = timebase_gen[other];
      if (cycle - passed_tics[band][id].pass_cycle > 2 * TIC_COUNT_LAG) counts_waited[band]++;
      first_uncounted[band]++;
      count_shown[band]++;
    end
  endfunction

  function automatic string tic_name(input int band, input int id);
    return $sformatf("TIC %0d (sample %0d)", passed_tics[band][id].num, passed_tics[band][id].sample);
  endfunction

  function automatic void check_count_lag(input int band);
    int id;
    int ready;
    id = first_uncounted[band];
    if (id >= passed_tics[band].size() || late_reported[band] == id) return;
    ready = passed_tics[band][id].pass_cycle;
    if (id > 0) begin
      passed_tic_t previous;
      previous = passed_tics[band][id-1];
      if (previous.tap_cycle < 0) return;
      if (previous.tap_cycle + HEADER_SLACK > ready) ready = previous.tap_cycle + HEADER_SLACK;
      if (previous.count_cycle + HEADER_SLACK > ready) ready = previous.count_cycle + HEADER_SLACK;
    end
    if (cycle - ready >= TIC_COUNT_LAG) begin
      late_reported[band] = id;
      fail($sformatf(
           "band %0d: %s passed at cycle %0d and free to count from cycle %0d, TIC_COUNT still %0d",
           band,
           tic_name(band, id),
           passed_tics[band][id].pass_cycle,
           ready,
           tic_count[band]
           ));
    end
  endfunction

  function automatic void check_enable(input int band);
    if (tic_enabled[band]) enabled_cycle[band] = cycle;
    if (tic_enabled[band] == model_tic_enable[band]) begin
      enable_mismatch[band] = 0;
    end else begin
      enable_mismatch[band]++;
      if (enable_mismatch[band] == ENABLE_LAG)
        fail($sformatf(
             "band %0d: o_tic_enabled %0b, TIC_CTRL written %0b", band, tic_enabled[band],
             model_tic_enable[band]));
    end
  endfunction

  function automatic bit view_shows(input int band, input longint num, input longint sample);
    tic_view_t entry[2];
    entry[0] = tic_next[band].earlier;
    entry[1] = tic_next[band].current;
    foreach (entry[k]) begin
      if (entry[k].valid && longint'(entry[k].num) == num && longint'(entry[k].sample) == sample)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A view entry may show a TIC that its sequence passed, or the next TIC of
  // the latest sequence while it is enabled
  function automatic bit view_may_show(input int band, input tic_view_t entry);
    int latest;
    latest = sequence_base[band].size() - 1;
    for (int seq = 0; seq <= latest; seq++) begin
      if (longint'(entry.sample) == sequence_base[band][seq] + longint'(entry.num) * sequence_period[band][seq]) begin
        if (longint'(entry.num) < sequence_passed[band][seq]) return 1'b1;
        if (seq == latest && longint'(entry.num) == sequence_passed[band][seq] &&
            cycle - enabled_cycle[band] <= VIEW_DELAY + 1)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A passed TIC is needed down to the block of the index less 16, whichever
  // sequence it belongs to, whatever TIC_CTRL holds now and whether it has
  // been counted or not. The next TIC of the enabled sequence is needed once
  // no TIC of that sequence is in that range.
  function automatic void check_view(input int band);
    longint first_block;
    bit latest_near;
    int latest;
    first_block = (longint'(index_before[band]) >>> BLOCK_SHIFT) - 16;
    latest = sequence_base[band].size() - 1;
    latest_near = 1'b0;
    view_checks[band]++;
    while (first_in_view[band] < passed_tics[band].size() &&
           (passed_tics[band][first_in_view[band]].sample >>> BLOCK_SHIFT) < first_block)
      first_in_view[band]++;
    for (int id = first_in_view[band]; id < passed_tics[band].size(); id++) begin
      if (passed_tics[band][id].sequence_number == latest) latest_near = 1'b1;
      if (cycle - passed_tics[band][id].pass_cycle >= VIEW_DELAY && !view_missing[band].exists(id) &&
          !view_shows(band, passed_tics[band][id].num, passed_tics[band][id].sample)) begin
        view_missing[band][id] = 1'b1;
        fail($sformatf(
             "band %0d: passed %s of sequence %0d, %0s, missing from the lane view with the index in block %0d",
             band,
             tic_name(band, id),
             passed_tics[band][id].sequence_number,
             (id < first_uncounted[band]) ? "counted" : "not counted",
             first_block + 16
             ));
      end
    end
    if (tic_check[band] && model_tic_enable[band] && !latest_near) begin
      longint next_sample;
      next_sample = model_tic_base[band] + model_tic_num[band] * model_tic_period[band];
      if (!view_shows(band, model_tic_num[band], next_sample))
        fail($sformatf(
             "band %0d: next TIC %0d missing from the lane view", band, model_tic_num[band]));
    end
    if (tic_next[band].earlier.valid && !view_extra[band].exists(longint'(tic_next[band].earlier.sample)) &&
        !view_may_show(band, tic_next[band].earlier)) begin
      view_extra[band][longint'(tic_next[band].earlier.sample)] = 1'b1;
      fail($sformatf(
           "band %0d: earlier entry of the view shows TIC %0d (sample %0d), not passed by its sequence",
           band,
           tic_next[band].earlier.num,
           tic_next[band].earlier.sample
           ));
    end
    if (tic_next[band].current.valid && !view_extra[band].exists(longint'(tic_next[band].current.sample)) &&
        !view_may_show(band, tic_next[band].current)) begin
      view_extra[band][longint'(tic_next[band].current.sample)] = 1'b1;
      fail($sformatf(
           "band %0d: current entry of the view shows TIC %0d (sample %0d), neither passed nor next of the enabled sequence",
           band,
           tic_next[band].current.num,
           tic_next[band].current.sample
           ));
    end
    if (tic_next[band].earlier.valid && tic_next[band].current.valid) views_with_two[band]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        while (tic_enabled[band] && sequence_base[band].size() > 0 &&
               longint'(sample_index[band]) > model_tic_base[band] + model_tic_num[band] * model_tic_period[band])
          pass_tic(band);
        if (!count_hold[band]) begin
          observe_count(band);
          check_count_lag(band);
        end
        check_enable(band);
        if (!tic_jump_window[band]) check_view(band);
      end
    end
  end

  // Chain driver
  int event_gap = 20;
  bit events_on = 1'b0;
  int events_sent = 0;
  int chain_wait = 0;
  int chain_wait_max = 0;
  bit channel_active[NUM_CHANNELS];
  logic [GEN_W-1:0] channel_gen[NUM_CHANNELS];
  logic [BAND_W-1:0] channel_band[NUM_CHANNELS];
  slot_idx_t channel_slot[NUM_CHANNELS];
  ch_t release_expected[$];
  int forced_kind = -1;
  int send_count = 0;
  int forced_channel = -1;
  int forced_band = -1;
  longint forced_tic = -1;
  sidx_t forced_sample = '0;
  bit expected_notch = 1'b0;
  logic [TIC_NUM_W-1:0] latch_tic = 32'd100;

  function automatic chain_event_t random_event();
    chain_event_t event_out;
    latch_payload_t latch;
    corr_acc_t acc;
    int ch;
    int pick;
    event_out = '0;
    ch = (forced_channel >= 0) ? forced_channel : $urandom_range(0, NUM_CHANNELS - 1);
    pick = $urandom_range(0, 99);
    if (!channel_active[ch]) begin
      event_out.ev.kind  = EV_START;
      channel_active[ch] = 1'b1;
      channel_gen[ch]++;
      channel_band[ch] =
          BAND_W'((forced_band >= 0) ? forced_band : $urandom_range(0, NUM_BANDS - 1));
      channel_slot[ch] = SLOT_IDX_W'($urandom_range(0, NUM_SLOTS - 1));
    end else if (forced_kind >= 0) begin
      event_out.ev.kind = ev_kind_e'(forced_kind);
    end else if (pick < 4) begin
      event_out.ev.kind = EV_STOP;
    end else if (pick < 50) begin
      event_out.ev.kind = EV_DUMP;
    end else begin
      event_out.ev.kind = EV_LATCH;
    end
    if (event_out.ev.kind == EV_STOP) begin
      channel_active[ch]  = 1'b0;
      event_out.ev.reason = stop_reason_e'($urandom_range(1, 6));
    end
    event_out.ev.ch = ch_t'(ch);
    event_out.ev.gen = channel_gen[ch];
    event_out.ev.band = channel_band[ch];
    event_out.ev.slot = channel_slot[ch];
    event_out.ev.mode = ch_mode_e'($urandom_range(0, 2));
    event_out.ev.profile = PROFILE_W'($urandom);
    event_out.ev.sample = {16'($urandom), 32'($urandom)};
    event_out.ev.epoch = $urandom;
    event_out.ev.apply_block = {8'($urandom), 32'($urandom)};
    if (event_out.ev.kind == EV_LATCH) begin
      latch = '0;
      latch.carr_cycles = $urandom;
      latch.carr_frac = $urandom;
      latch.epoch = ($urandom_range(0, 3) == 0) ? 32'($urandom_range(0, 1)) : $urandom;
      case ($urandom_range(
          0, 3
      ))
        0: latch.chip = 9'd0;
        1: latch.chip = 9'd510;
        default: latch.chip = 9'($urandom_range(0, 510));
      endcase
      case ($urandom_range(
          0, 3
      ))
        0: latch.code_frac = 32'($urandom_range(0, 'h1_0000));
        1: latch.code_frac = 32'hFFFF_FFFF - 32'($urandom_range(0, 'h1_0000));
        default: latch.code_frac = $urandom;
      endcase
      latch.words.carr_word = $urandom;
      latch.words.code_word = $urandom;
      latch_tic = latch_tic + 32'($urandom_range(0, 1));
      latch.tic = latch_tic;
      if (forced_tic >= 0) begin
        latch.tic = TIC_NUM_W'(forced_tic);
        event_out.ev.sample = forced_sample;
      end
      event_out.ev.payload = PAYLOAD_W'(latch);
    end else if (event_out.ev.kind == EV_DUMP) begin
      acc.e_i = ACC_W'($urandom);
      acc.e_q = ACC_W'($urandom);
      acc.p_i = ACC_W'($urandom);
      acc.p_q = ACC_W'($urandom);
      acc.l_i = ACC_W'($urandom);
      acc.l_q = ACC_W'($urandom);
      acc.n_i = ACC_W'($urandom);
      acc.n_q = ACC_W'($urandom);
      acc.h_i = ACC_W'($urandom);
      acc.h_q = ACC_W'($urandom);
      event_out.ev.payload = acc;
      case ($urandom_range(
          0, 3
      ))
        0: event_out.ev.blank = '0;
        1:
        event_out.ev.blank = {
          16'($urandom_range(20000, 32767)),
          16'($urandom_range(32768, 65535)),
          16'($urandom_range(20000, 32767)),
          16'($urandom_range(32768, 65535))
        };
        default: event_out.ev.blank = {$urandom, $urandom};
      endcase
    end
    event_out.loop.state = trk_state_e'($urandom);
    event_out.loop.phase_lock = 1'($urandom);
    event_out.loop.freq_lock = 1'($urandom);
    event_out.loop.code_lock = 1'($urandom);
    event_out.loop.coasted = 1'($urandom);
    event_out.loop.blanked = 1'($urandom);
    event_out.loop.cn0 = 16'($urandom);
    event_out.loop.doppler = $urandom;
    event_out.loop.coh_ms = 4'($urandom);
    event_out.mtm = '0;
    event_out.mtm.string_epoch_count = $urandom;
    return event_out;
  endfunction

  // A stop offered in the first cycle after a reset, on a channel that the reset freed
  bit offer_at_release = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cev_valid <= 1'b0;
      chain_wait = 0;
      if (offer_at_release) begin
        chain_event_t stop;
        stop = '0;
        stop.ev.kind = EV_STOP;
        stop.ev.ch = ch_t'(NUM_CHANNELS - 1);
        stop.ev.reason = STOP_HOST;
        cev_valid <= 1'b1;
        cev <= stop;
      end
    end else begin
      if (cev_valid && cev_ready) begin
        record_t record;
        record_of_event(cev, record);
        if (record.size() > 0) expected_events.push_back(record);
        if (cev.ev.kind == EV_STOP) release_expected.push_back(cev.ev.ch);
        events_sent++;
      end
      if (cev_valid && !cev_ready) begin
        chain_wait++;
        if (chain_wait > chain_wait_max) chain_wait_max = chain_wait;
      end else begin
        chain_wait = 0;
      end
      if (!cev_valid || cev_ready) begin
        if ((events_on && $urandom_range(0, event_gap) == 0) || send_count > 0) begin
          if (send_count > 0) send_count--;
          cev_valid <= 1'b1;
          cev <= random_event();
        end else begin
          cev_valid <= 1'b0;
        end
      end
    end
  end

  // Release pulses, one per stop, in order
  always @(posedge clk) begin
    if (rst_n && released_valid) begin
      if (release_expected.size() == 0) begin
        fail("release without a stop");
      end else begin
        ch_t ch;
        ch = release_expected.pop_front();
        if (released_ch != ch)
          fail($sformatf("release of channel %0d, expected %0d", released_ch, ch));
      end
    end
  end

  // Memory: random ready, in-order responses, stalls and errors on request
  jsh_wsrc_mem memory = new(axi);
  int bursts_total = 0;
  int bursts_split = 0;
  int burst_beats_max = 0;
  longint ring_size_now = RING_BYTES;

  initial begin
    memory.aw_ready_pct = 70;
    memory.w_ready_pct  = 70;
    memory.b_delay_max  = 12;
    memory.run();
  end

  // Bursts against the ring and the 4 KB rule
  always @(posedge clk) begin
    if (rst_n && axi.aw_valid && axi.aw_ready) begin
      int beats;
      longint offset;
      beats = int'(axi.aw.len) + 1;
      bursts_total++;
      if (beats > burst_beats_max) burst_beats_max = beats;
      offset = longint'(axi.aw.addr) - longint'(RING_BASE);
      if (int'(axi.aw.addr[11:0]) + beats * 8 > 4096) fail("record burst crosses 4 KB");
      if (int'(axi.aw.addr[11:0]) + beats * 8 == 4096) bursts_split++;
      if (beats > 16) fail("record burst longer than 16 beats");
      if (offset < 0 || offset + beats * 8 > ring_size_now)
        fail($sformatf("burst at %h outside the ring", axi.aw.addr));
    end
  end

  // Threshold pulses, checked against the write pointer as it moves
  int threshold_now = 0;
  logic [PTR_W_TB-1:0] ring_rd_now = '0;
  bit threshold_expected[$];
  int threshold_pulses = 0;
  logic [PTR_W_TB-1:0] last_wr = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      threshold_expected.delete();
      threshold_pulses = 0;
      last_wr = '0;
    end else begin
      if (dut.ring_wr != last_wr) begin
        longint fill;
        fill = longint'(dut.ring_wr) - longint'(ring_rd_now);
        if (fill < 0) fill += ring_size_now / 8;
        threshold_expected.push_back(threshold_now != 0 && fill * 8 >= threshold_now);
        last_wr = dut.ring_wr;
      end
      if (irq_threshold) threshold_pulses++;
    end
  end

  // Host reader
  int records_read = 0;
  int records_skipped = 0;
  longint last_seq = -1;
  int seq_gaps = 0;
  int count_by_type[8];
  int tics_blanked = 0;
  logic [31:0] host_rd = '0;

  // A TIC header takes both indices in the cycle its TIC is counted, so its
  // own index is that of the count, give or take the slack of the pipeline
  function automatic void check_tic_record(input record_t record);
    int band;
    tic_t tic;
    passed_tic_t passed;
    longint own;
    longint index0;
    longint index1;
    band = int'(record[0][40]);
    if (band >= NUM_BANDS) begin
      fail("TIC record of a missing band");
      return;
    end
    forever begin
      if (expected_tics[band].size() == 0) begin
        fail($sformatf(
             "TIC record %0d (sample %0d) of band %0d not expected",
             record[1][31:0],
             record[4][47:0],
             band
             ));
        return;
      end
      tic = expected_tics[band].pop_front();
      passed = passed_tics[band][tic.id];
      if (TIC_NUM_W'(passed.num) == record[1][31:0] && SAMPLE_IDX_W'(passed.sample) == record[4][47:0]) break;
      records_skipped++;
    end
    passed_tics[band][tic.id].header_cycle = cycle;
    if (passed.count_cycle < 0) begin
      fail($sformatf("band %0d: header of TIC %0d read before TIC_COUNT showed it", band, passed.num));
      return;
    end
    if (record[0][63:40] != {REC_TIC, 8'hFF, 4'(REC_TIC_WORDS), 4'(band)} || record[0][39:32] != passed.gens[band]) begin
      fail($sformatf("TIC header %h", record[0]));
    end
    if (record[1] != {16'd0, passed.gens[1], passed.gens[0], TIC_NUM_W'(passed.num)})
      fail($sformatf("TIC word 1 %h", record[1]));
    if (record[4][63:48] != 0) fail($sformatf("TIC word 4 %h", record[4]));
    if (record.size() != REC_TIC_WORDS) fail($sformatf("TIC record of %0d words", record.size()));
    else begin
      logic [BLANK_TOTAL_W-1:0] blanked;
      blanked = blanked_of_tic(band, tic.low, passed.sample);
      if (record[5] != {32'd0, blanked})
        fail($sformatf("TIC %0d word 5 %h, blanked count %h", passed.num, record[5], blanked));
      if (blanked != 0) tics_blanked++;
    end
    if (record[2][63:48] != 0 || record[3][63:48] != 0) fail("TIC index words have high bits set");
    index0 = longint'(record[2][47:0]);
    index1 = longint'(record[3][47:0]);
    own = (band == 0) ? index0 : index1;
    if (own <= passed.sample) fail("TIC header index not past the TIC sample");
    if (own > passed.count_index + TIC_INDEX_SLACK || own < passed.count_index - TIC_INDEX_SLACK)
      fail($sformatf(
           "band %0d: TIC %0d header index %0d, index %0d when TIC_COUNT showed it",
           band,
           passed.num,
           own,
           passed.count_index
           ));
    if (!index_history_low.exists(
            index0
        ) || index1 < index_history_low[index0] || index1 > index_history_high[index0]) begin
      fail($sformatf("TIC indices %0d and %0d never seen in one cycle", index0, index1));
    end
  endfunction

  function automatic bit same_record(input record_t left, input record_t right);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[word]) begin
      if (left[word] !== right[word]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_event_record(input record_t record);
    record_t expected;
    forever begin
      if (expected_events.size() == 0) begin
        fail($sformatf("record %h not expected", record[0]));
        return;
      end
      expected = expected_events.pop_front();
      expected[0][31:0] = record[0][31:0];
      if (same_record(expected, record)) break;
      records_skipped++;
      if (records_skipped > 100000) return;
    end
  endfunction

  task automatic host_read_ring();
    logic [31:0] wr;
    reg_read(REG_RING_WR, wr);
    while (host_rd != wr) begin
      record_t record;
      logic [REC_W-1:0] header;
      int len;
      longint seq;
      header = memory.read_word(RING_BASE + AXI_ADDR_W'(host_rd));
      len = int'(header[47:44]);
      if (len < 2 || len > 8) begin
        fail($sformatf("record at offset %0d has length %0d", host_rd, len));
        host_rd = wr;
        break;
      end
      for (int word = 0; word < len; word++) begin
        record.push_back(memory.read_word(RING_BASE + AXI_ADDR_W'(host_rd)));
        host_rd = 32'((longint'(host_rd) + 8) % ring_size_now);
      end
      seq = longint'(header[31:0]);
      if (seq <= last_seq) fail($sformatf("sequence %0d after %0d", seq, last_seq));
      seq_gaps += int'(seq - last_seq - 1);
      last_seq = seq;
      records_read++;
      count_by_type[header[58:56]]++;
      if (header[63:56] == REC_TIC) check_tic_record(record);
      else check_event_record(record);
    end
    reg_write(REG_RING_RD, host_rd);
    ring_rd_now = PTR_W_TB'(host_rd >> 3);
  endtask

  bit host_reading = 1'b0;

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_with_host(input int cycles);
    int stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      if (host_reading) host_read_ring();
      wait_cycles($urandom_range(20, 200));
    end
  endtask

  task automatic drain();
    logic [31:0] status;
    events_on = 1'b0;
    wait_cycles(200);
    for (int round = 0; round < 50; round++) begin
      host_read_ring();
      wait_cycles(100);
    end
    reg_read(REG_REC_STATUS, status);
  endtask

  task automatic send_one(input int ch, input int kind);
    forced_channel = ch;
    forced_kind = kind;
    send_count = 1;
    do @(negedge clk); while (send_count != 0 || cev_valid);
    forced_channel = -1;
    forced_kind = -1;
  endtask

  // Wait stop_cycle no TIC of any band is about to pass or has just passed
  task automatic wait_away_from_tics(input longint margin);
    bit near;
    do begin
      @(negedge clk);
      near = 1'b0;
      for (int band = 0; band < NUM_BANDS; band++) begin
        longint next_sample;
        next_sample = model_tic_base[band] + model_tic_num[band] * model_tic_period[band];
        if (model_tic_enable[band] && next_sample - longint'(sample_index[band]) < margin)
          near = 1'b1;
        if (model_last_tic[band] >= 0 && longint'(sample_index[band]) - model_last_tic[band] < margin)
          near = 1'b1;
      end
    end while (near);
  endtask

  task automatic write_base(input int band, input longint base);
    reg_write(REG_TIC_BASE_LO + MEAS_BAND_STRIDE * 16'(band), base[31:0]);
    reg_write(REG_TIC_BASE_HI + MEAS_BAND_STRIDE * 16'(band), 32'(base[47:32]));
  endtask

  // Period and base of a new sequence, in the registers and the model
  task automatic write_sequence(input int band, input longint base, input longint period);
    reg_write(REG_TIC_PERIOD + MEAS_BAND_STRIDE * 16'(band), 32'(period));
    write_base(band, base);
    model_tic_base[band] = base;
    model_tic_period[band] = period;
    model_tic_num[band] = 0;
    sequence_base[band].push_back(base);
    sequence_period[band].push_back(period);
    sequence_passed[band].push_back(0);
    @(negedge clk);
  endtask

  // Restarts that come while the header of the TIC passed before them is
  // still to be built
  int early_restarts[NUM_BANDS];

  // TIC_CTRL set on the sequence written. TIC_COUNT goes back to 0 with the
  // write, so it is not compared until settle_count.
  task automatic start_sequence(input int band);
    bit header_waits;
    bit accepted;
    header_waits = passed_tics[band].size() > 0 && passed_tics[band][$].tap_cycle < 0;
    count_hold[band] = 1'b1;
    reg_write_status(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, accepted);
    model_tic_enable[band] = accepted;
    if (!accepted) return;
    if (header_waits) early_restarts[band]++;
    while (first_uncounted[band] < passed_tics[band].size() &&
           passed_tics[band][first_uncounted[band]].sequence_number != sequence_base[band].size() - 1) begin
      fail($sformatf(
           "band %0d: restart taken while TIC %0d of the stopped sequence waits to be counted",
           band,
           passed_tics[band][first_uncounted[band]].num
           ));
      first_uncounted[band]++;
    end
  endtask

  task automatic settle_count(input int band);
    count_shown[band] = 0;
    count_hold[band] = 1'b0;
    tic_check[band] = model_tic_enable[band];
  endtask

  // Waits until every TIC passed is counted, so that a restart is not
  // refused with BUSY
  task automatic wait_counted(input int band);
    int guard;
    guard = 0;
    while (first_uncounted[band] < passed_tics[band].size() && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
  endtask

  task automatic enable_tic(input int band, input longint base, input longint period = TIC_PERIOD);
    wait_counted(band);
    write_sequence(band, base, period);
    start_sequence(band);
    wait_cycles(3);
    settle_count(band);
  endtask

  task automatic disable_tic(input int band);
    tic_check[band] = 1'b0;
    reg_write(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd0);
    model_tic_enable[band] = 1'b0;
  endtask

  task automatic wait_tic_pass(input int band);
    longint seen;
    seen = model_tic_num[band];
    while (model_tic_num[band] == seen) @(negedge clk);
    while (longint'(tic_count[band]) != model_tic_num[band]) @(negedge clk);
  endtask

  // Runs until the writer is past block B + 17 of the band's last passed TIC,
  // so that the lanes could have needed it all that time
  task automatic run_past_last_tic(input int band);
    longint last_block;
    last_block = model_last_tic[band] >>> BLOCK_SHIFT;
    while ((longint'(index_before[band]) >>> BLOCK_SHIFT) <= last_block + 17) begin
      if (host_reading) host_read_ring();
      wait_cycles(200);
    end
  endtask

  // A new base in block W + blocks_ahead, far enough past the index that its
  // TIC is not passed while the register writes are still going on
  function automatic longint base_ahead(input int band, input int blocks_ahead);
    return ((longint'(sample_index[band]) >>> BLOCK_SHIFT) + blocks_ahead) * BLOCK_SAMPLES + $urandom_range(
        100, 255);
  endfunction

  // Runs with the host until the band's sequence passes its next TIC, and
  // returns in the cycle after the pass
  task automatic run_to_tic_pass(input int band);
    longint seen;
    seen = model_tic_num[band];
    while (model_tic_base[band] + model_tic_num[band] * model_tic_period[band] - longint'(sample_index[band]) > 64) begin
      if (host_reading) host_read_ring();
      wait_cycles(50);
    end
    while (model_tic_num[band] == seen) @(negedge clk);
  endtask

  // Holds the index of every band once the band's index reaches target
  task automatic hold_index_from(input int band, input longint target);
    index_hold = 1'b0;
    while (target - longint'(sample_index[band]) > 64) begin
      host_read_ring();
      wait_cycles(100);
    end
    while (longint'(sample_index[band]) < target) @(negedge clk);
    index_hold = 1'b1;
    wait_cycles(4);
  endtask

  task automatic wait_tic_count(input int band, input longint count, input int limit);
    int guard;
    guard = 0;
    while (longint'(tic_count[band]) < count && guard < limit) begin
      @(negedge clk);
      guard++;
    end
    if (longint'(tic_count[band]) != count)
      fail($sformatf("band %0d: TIC_COUNT %0d, expected %0d", band, tic_count[band], count));
  endtask

  // A jump of the index by three periods and a little, with the first samples
  // after it all flagged, so that word 5 of a jumped TIC fails if it takes
  // any of them
  function automatic void jump_over_tics(input int band);
    flag_from[band] = longint'(sample_index[band]) + longint'(TIC_PERIOD) * 3 + 17;
    flag_to[band] = flag_from[band] + 16;
    jump_request[band] = int'(TIC_PERIOD) * 3 + 17;
  endfunction

  task automatic release_tap(input int band);
    tap_catch_up[band] = 1'b1;
    tap_hold[band] = 1'b0;
  endtask

  // The headers of the count TICs passed from first_id on have been read
  task automatic check_tic_headers(input int band, input int first_id, input int count);
    while (tap_catch_up[band]) begin
      host_read_ring();
      wait_cycles(100);
    end
    run_with_host(2000);
    if (first_id + count > passed_tics[band].size())
      fail($sformatf("band %0d: %0d TICs passed, expected %0d", band, passed_tics[band].size(), first_id + count));
    for (int id = first_id; id < first_id + count && id < passed_tics[band].size(); id++) begin
      if (passed_tics[band][id].header_cycle < 0)
        fail($sformatf("band %0d: header of %s not read", band, tic_name(band, id)));
    end
  endtask

  // Right after a pass of a TIC that has to wait for the held tap to be
  // counted: a clear, a restart refused with START_LATE on the TIC's block
  // and with BUSY above it, and the count unchanged until the tap is let go.
  // The TIC is then counted and the headers of the TIC before and of this one
  // are read.
  task automatic clear_with_tic_waiting(input int band, input longint counted, input int first_id);
    index_hold = 1'b1;
    disable_tic(band);
    if (longint'(tic_count[band]) != counted)
      fail($sformatf("band %0d: TIC_COUNT %0d at the clear, expected %0d", band, tic_count[band], counted));
    write_base(band, (model_last_tic[band] >>> BLOCK_SHIFT) * BLOCK_SAMPLES + BLOCK_SAMPLES - 1);
    reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_START_LATE);
    write_base(band, base_ahead(band, 2));
    reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_BUSY);
    index_hold = 1'b0;
    run_with_host(600);
    if (longint'(tic_count[band]) != counted)
      fail($sformatf(
           "band %0d: TIC_COUNT %0d before the tap was let go, expected %0d", band, tic_count[band], counted));
    release_tap(band);
    wait_tic_count(band, counted + 1, 2000);
    check_tic_headers(band, first_id, 2);
    run_past_last_tic(band);
    enable_tic(band, base_ahead(band, 1));
  endtask

  // Bases behind the tap. The writer stand-in is put 38 samples below the
  // tap, as the sample input's word buffer and write queue can hold them, so
  // a base at the start of block W lies up to 293 samples behind the tap.
  localparam int TAP_TO_WRITER = 38;
  localparam int BEHIND_JUMP = 1000;

  int notch_checks[NUM_BANDS];
  int behind_cases[NUM_BANDS];

  // Notch flag of the first tapped sample at or above a TIC sample
  function automatic bit notch_at(input int band, input longint sample);
    for (longint index = sample; index < sample + 2 * BEHIND_JUMP; index++) begin
      if (notch_of_tap[band].exists(index)) return notch_of_tap[band][index];
    end
    fail($sformatf("band %0d: no tapped sample at or above %0d", band, sample));
    return 1'b0;
  endfunction

  // A latch of the TIC on a channel of the band, whose record carries the
  // TIC's notch flag
  task automatic check_tic_notch(input int band, input longint num, input longint sample);
    if (channel_active[band]) send_one(band, int'(EV_STOP));
    forced_band = band;
    send_one(band, int'(EV_START));
    forced_band = -1;
    forced_tic = num;
    forced_sample = SAMPLE_IDX_W'(sample);
    expected_notch = notch_at(band, sample);
    send_one(band, int'(EV_LATCH));
    forced_tic = -1;
    expected_notch = 1'b0;
    notch_checks[band]++;
  endtask

  // Holds the index once it reaches hold_at and checks where the tap and W
  // then stand
  task automatic hold_index_at(input int band, input longint hold_at);
    longint tap;
    do @(negedge clk); while (longint'(sample_index[band]) != hold_at);
    index_hold = 1'b1;
    wait_cycles(20);
    tap = hold_at - TAP_LAG - TAP_LAG_STEP * band - 1;
    if (longint'(tap_index[band]) != tap || longint'(writer_block[band]) != ((tap - TAP_TO_WRITER) >>> BLOCK_SHIFT))
      fail($sformatf(
           "band %0d: tap %0d and W %0d with the index held at %0d",
           band,
           tap_index[band],
           writer_block[band],
           hold_at
           ));
  endtask

  // Enables a sequence on a base behind the tap, with the index held through
  // the register writes or moving on during the enable. Its TIC 0 record is
  // checked by the model, its notch flag by a latch one block later, and
  // TIC 1, which counts the rest, once it has passed.
  task automatic enable_behind(input int band, input longint base, input bit held);
    int flagged;
    flagged = 0;
    foreach (flagged_taps[band][k])
      flagged += int'(flagged_taps[band][k] >= base && flagged_taps[band][k] < longint'(tap_index[band]));
    $display(
        "band %0d: TIC 0 on sample %0d, %0d behind the tap, %0d of them flagged, notch flag %0d (%s)",
        band, base, longint'(tap_index[band]) - base, flagged, notch_at(band, base),
        held ? "held" : "moving");
    wait_counted(band);
    write_sequence(band, base, TIC_PERIOD);
    if (!held) index_hold = 1'b0;
    start_sequence(band);
    index_hold = 1'b0;
    wait_cycles(5);
    settle_count(band);
    wait_cycles(BLOCK_SAMPLES);
    check_tic_notch(band, 0, base);
    while (model_tic_num[band] < 2) begin
      host_read_ring();
      wait_cycles(200);
    end
    disable_tic(band);
    notch_on[band] = 1'b0;
    behind_cases[band]++;
  endtask

  // Base behind the held tap by the given count. The hold comes where block
  // W starts low enough for it, and the notch flag changes between the base
  // and the tap.
  task automatic tic_behind_tap(input int band, input int behind, input bit held);
    longint lag;
    longint offset_min;
    longint offset;
    longint hold_at;
    longint base;
    lag = TAP_LAG + TAP_LAG_STEP * band;
    offset_min = longint'(behind - TAP_TO_WRITER) + (held ? 0 : 3);
    if (offset_min < 0) offset_min = 0;
    offset  = longint'($urandom_range(int'(offset_min), BLOCK_SAMPLES - 1));
    hold_at = longint'(sample_index[band]) + 700;
    hold_at += (offset - (hold_at - writer_lag[band]) % BLOCK_SAMPLES + BLOCK_SAMPLES) % BLOCK_SAMPLES;
    base = hold_at - lag - 1 - behind;
    notch_invert[band] = 1'($urandom);
    notch_edge[band] = (behind > 0) ? base + 1 + longint'($urandom_range(0, behind - 1)) :
        base + longint'($urandom_range(0, 1));
    notch_on[band] = 1'b1;
    hold_index_at(band, hold_at);
    if ((base >>> BLOCK_SHIFT) < longint'(writer_block[band]))
      fail($sformatf("band %0d: base %0d below W %0d", band, base, writer_block[band]));
    enable_behind(band, base, held);
  endtask

  // A jump of the index ending 100 samples into a block. A base below its end
  // must get START_LATE, and one at its end, 50 samples behind the tap, is
  // served from the samples tapped after the jump.
  task automatic tic_after_jump(input int band);
    longint lag;
    longint jump_end;
    longint base;
    lag = TAP_LAG + TAP_LAG_STEP * band;
    do
      @(negedge clk);
    while (((longint'(sample_index[band]) + BEHIND_JUMP) % BLOCK_SAMPLES) != 100);
    jump_end = longint'(sample_index[band]) + BEHIND_JUMP;
    notch_invert[band] = 1'($urandom);
    notch_edge[band] = jump_end + 1 + longint'($urandom_range(0, 48));
    notch_on[band] = 1'b1;
    jump_request[band] = BEHIND_JUMP;
    hold_index_at(band, jump_end + lag + 51);
    base = jump_end - 1;
    write_base(band, base);
    reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_START_LATE);
    enable_behind(band, jump_end, 1'b1);
  endtask

  // Every record read, dropped or missing since the last reset, and every stop released. A last
  // record that is surely written comes first, so that no drop trails the last sequence number read.
  task automatic check_accounting(output logic [31:0] dropped);
    drain();
    send_one(0, int'(EV_DUMP));
    drain();
    reg_read(REG_REC_DROPPED, dropped);
    if (seq_gaps != int'(dropped))
      fail($sformatf("sequence gaps %0d, REC_DROPPED %0d", seq_gaps, dropped));
    if (last_seq + 1 != longint'(records_read) + longint'(dropped)) begin
      fail(
          $sformatf(
          "last sequence %0d with %0d records read and %0d dropped", last_seq, records_read, dropped
          ));
    end
    if (chain_wait_max > CHAIN_WAIT_LIMIT)
      fail($sformatf("chain held for %0d cycles", chain_wait_max));
    records_skipped += expected_events.size();
    expected_events.delete();
    for (int band = 0; band < NUM_BANDS; band++) begin
      records_skipped += expected_tics[band].size();
      expected_tics[band].delete();
    end
    if (records_skipped != int'(dropped)) begin
      fail($sformatf(
           "%0d expected records missing from the ring, REC_DROPPED %0d", records_skipped, dropped
           ));
    end
    if (release_expected.size() != 0) fail("stops without a release");
  endtask

  // Moves of RING_WR since the last reset that ended at or above the threshold
  function automatic int threshold_moves();
    int count;
    count = 0;
    foreach (threshold_expected[index]) count += int'(threshold_expected[index]);
    return count;
  endfunction

  // Ring of RING_BYTES with every record type on, and a TIC sequence on each band
  task automatic start_writer(input int threshold);
    reg_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(RING_BASE[39:32]));
    reg_write(REG_RING_SIZE, RING_BYTES);
    ring_size_now = RING_BYTES;
    host_rd = '0;
    ring_rd_now = '0;
    threshold_now = threshold;
    reg_write(REG_RING_THRESHOLD, threshold_now);
    model_ctrl = 3'b111;
    reg_write(REG_MEAS_CTRL, 32'(model_ctrl));
    for (int band = 0; band < NUM_BANDS; band++)
      enable_tic(band, longint'(sample_index[band]) + 300 + band * 1000);
  endtask

  function automatic void forget_tics(input int band);
    passed_tics[band].delete();
    view_missing[band].delete();
    view_extra[band].delete();
    first_uncounted[band] = 0;
    first_untapped[band] = 0;
    first_in_view[band] = 0;
    late_reported[band] = -1;
    count_shown[band] = 0;
    count_hold[band] = 1'b0;
    enabled_cycle[band] = -1000;
    enable_mismatch[band] = 0;
    tic_jump_window[band] = 1'b0;
    tic_check[band] = 1'b0;
  endfunction

  // What the reset takes from the unit, the testbench forgets with it: records, TICs, taps,
  // channels, the ring and the record count. The index restarts at 0 and the time-base
  // generations too, as the sample inputs' do.
  function automatic void forget_traffic();
    expected_events.delete();
    release_expected.delete();
    index_history_low.delete();
    index_history_high.delete();
    for (int band = 0; band < NUM_BANDS; band++) begin
      expected_tics[band].delete();
      sequence_base[band].delete();
      sequence_period[band].delete();
      sequence_passed[band].delete();
      flagged_taps[band].delete();
      notch_of_tap[band].delete();
      model_tic_enable[band] = 1'b0;
      model_tic_num[band] = 0;
      model_last_tic[band] = -1;
      jump_request[band] = 0;
      timebase_gen[band] = '0;
      tap_hold[band] = 1'b0;
      tap_catch_up[band] = 1'b0;
      flag_from[band] = 0;
      flag_to[band] = 0;
      forget_tics(band);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) channel_active[ch] = 1'b0;
    model_ctrl = 3'b000;
    ring_size_now = 0;
    threshold_now = 0;
    host_rd = '0;
    ring_rd_now = '0;
    last_seq = -1;
    seq_gaps = 0;
    records_read = 0;
    records_skipped = 0;
    events_on = 1'b0;
    send_count = 0;
  endfunction

  // Core reset low at exactly one clock edge, with a read of MEAS_CTRL on the bus and a stop on
  // the chain at the first edge out of it
  task automatic reset_one_edge();
    reg_rsp_t rsp;
    int sent_before;
    bus.lock.get(1);
    @(negedge clk);
    rst_n = 1'b0;
    offer_at_release = 1'b1;
    forget_traffic();
    sent_before = events_sent;
    @(negedge clk);
    rst_n = 1'b1;
    offer_at_release = 1'b0;
    bus.offer_now(1'b0, REG_MEAS_CTRL, '0, 20, rsp);
    if (!rsp.valid || rsp.error || rsp.rdata !== '0)
      fail($sformatf("MEAS_CTRL read in the first cycle after the reset: valid %0b error %0b data %h",
                     rsp.valid, rsp.error, rsp.rdata));
    bus.lock.put(1);
    wait_cycles(10);
    if (events_sent != sent_before + 1 || release_expected.size() != 0)
      fail("stop offered in the first cycle after the reset not taken or not released");
  endtask

  task automatic check_reset_values();
    logic [REG_ADDR_W-1:0] window[9] = '{
        REG_MEAS_CTRL, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_WR, REG_RING_RD,
        REG_RING_THRESHOLD, REG_REC_DROPPED, REG_REC_STATUS
    };
    logic [REG_ADDR_W-1:0] band_window[5] = '{
        REG_TIC_PERIOD, REG_TIC_BASE_LO, REG_TIC_BASE_HI, REG_TIC_COUNT, REG_TIC_CTRL
    };
    logic [31:0] value;
    foreach (window[k]) begin
      reg_read(window[k], value);
      if (value !== '0) fail($sformatf("register %h reads %h after the reset", window[k], value));
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      foreach (band_window[k]) begin
        reg_read(band_window[k] + MEAS_BAND_STRIDE * 16'(band), value);
        if (value !== '0)
          fail($sformatf("band %0d register %h reads %h after the reset", band, band_window[k], value));
      end
      if (tic_enabled[band] || tic_count[band] != 0 || tic_next[band].earlier.valid || tic_next[band].current.valid)
        fail($sformatf("band %0d TIC outputs not at rest after the reset", band));
    end
    reg_write_refused(REG_MEAS_CTRL, 32'd1, CMD_BAD_ARG);
  endtask

  // Three resets of one edge in traffic, each with records being built, queued in the FIFO and
  // written, TICs enabled and the ring away from its reset state. Each new run after a reset
  // starts from sequence number 0 and is checked against the model.
  task automatic case_reset_one();
    logic [31:0] dropped;
    for (int round = 0; round < 3; round++) begin
      int guard;
      start_writer(RING_BYTES / 2);
      host_reading = 1'b1;
      event_gap = 6 + 6 * round;
      events_on = 1'b1;
      run_with_host(8000 + 4000 * round);
      guard = 0;
      while (!(memory.in_flight() > 0 && cev_valid && !cev_ready) && guard < 20000) begin
        @(negedge clk);
        guard++;
      end
      if (guard == 20000) fail("no record write in flight to meet the reset");
      reset_one_edge();
      check_reset_values();
    end
    // The threshold model holds only while the host leaves RING_RD alone, so the threshold is
    // armed with the host away until the ring fills
    start_writer(0);
    events_on = 1'b1;
    run_with_host(20000);
    drain();
    threshold_now = RING_BYTES / 2;
    reg_write(REG_RING_THRESHOLD, threshold_now);
    host_reading = 1'b0;
    events_on = 1'b1;
    wait_cycles(12000);
    events_on = 1'b0;
    wait_cycles(500);
    reg_write(REG_RING_THRESHOLD, 32'd0);
    threshold_now = 0;
    host_reading = 1'b1;
    check_accounting(dropped);
    if (records_read < 100) fail($sformatf("only %0d records read after the last reset", records_read));
    if (memory.errors != 0)
      fail($sformatf("%0d write protocol errors at the memory", memory.errors));
    if (threshold_pulses == 0 || threshold_pulses != threshold_moves())
      fail($sformatf("%0d threshold interrupts after the last reset, expected %0d", threshold_pulses,
                     threshold_moves()));
    $display("records read %0d and dropped %0d after the last reset, %0d threshold interrupts, events %0d",
             records_read, dropped, threshold_pulses, events_sent);
  endtask

  task automatic finish_verdict();
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "meas");
    end
  endtask

  // Main sequence
  int drops_irq = 0;
  int axi_error_irq = 0;

  always @(posedge clk) begin
    if (rst_n && irq_drop) drops_irq++;
    if (rst_n && irq_axi_error) axi_error_irq++;
  end

  string test_name;

  initial begin
    logic [31:0] value;
    logic [31:0] ring_wr_before;
    logic [31:0] dropped;
    reg_rsp_t rsp;

    for (int band = 0; band < NUM_BANDS; band++) begin
      jump_request[band] = 0;
      writer_lag[band] = WRITER_LAG;
      notch_on[band] = 1'b0;
      notch_checks[band] = 0;
      behind_cases[band] = 0;
      model_tic_enable[band] = 1'b0;
      model_tic_period[band] = TIC_PERIOD;
      model_last_tic[band] = -1;
      view_checks[band] = 0;
      views_with_two[band] = 0;
      early_restarts[band] = 0;
      counts_waited[band] = 0;
      tap_hold[band] = 1'b0;
      tap_catch_up[band] = 1'b0;
      flag_from[band] = 0;
      flag_to[band] = 0;
      forget_tics(band);
      timebase_gen[band] = GEN_W'(band * 16 + 3);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      channel_active[ch] = 1'b0;
      channel_gen[ch] = '0;
    end
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (test_name == "reset_one") begin
      case_reset_one();
      finish_verdict();
    end

    // Register checks: limits, locks and late TICs
    reg_write_refused(REG_TIC_PERIOD, 32'd4351, CMD_BAD_ARG);
    reg_write_refused(REG_TIC_CTRL, 32'd1, CMD_BAD_ARG);
    reg_write(REG_TIC_PERIOD, TIC_PERIOD);
    wait_cycles(2000);
    reg_write(REG_TIC_BASE_LO, 32'd10);
    reg_write_refused(REG_TIC_CTRL, 32'd1, CMD_START_LATE);
    reg_write_refused(REG_RING_SIZE, 32'h0100_0040, CMD_BAD_ARG);
    bus.read(16'h0024, value, rsp);
    if (!rsp.error) fail("unmapped measurement register did not answer error");
    bus.read(REG_TIC_PERIOD + MEAS_BAND_STRIDE * 16'(NUM_BANDS), value, rsp);
    if (!rsp.error) fail("TIC register of a missing band did not answer error");

    // Smallest ring. Below 128 bytes an 8-word record and the free word do
    // not fit, so the size is refused, and so is the writer on the reset size.
    reg_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(RING_BASE[39:32]));
    reg_write_refused(REG_MEAS_CTRL, 32'd1, CMD_BAD_ARG);
    reg_write_refused(REG_MEAS_CTRL, 32'd7, CMD_BAD_ARG);
    reg_write(REG_MEAS_CTRL, 32'd6);
    reg_write(REG_MEAS_CTRL, 32'd0);
    reg_write_refused(REG_RING_SIZE, 32'd64, CMD_BAD_ARG);
    reg_write_refused(REG_RING_SIZE, 32'(RING_BYTES_MIN - 1), CMD_BAD_ARG);
    reg_write_refused(REG_RING_SIZE, 32'd0, CMD_BAD_ARG);
    reg_read(REG_RING_SIZE, value);
    if (value != 32'd0) fail($sformatf("RING_SIZE %0d after refused writes", value));
    reg_write(REG_RING_SIZE, RING_BYTES_MIN);
    ring_size_now = RING_BYTES_MIN;
    model_ctrl = 3'b111;
    reg_write(REG_MEAS_CTRL, 32'(model_ctrl));
    begin
      int read_before;
      read_before = records_read;
      send_one(0, int'(EV_START));
      for (int record = 0; record < 6; record++) begin
        send_one(0, (record % 2 == 0) ? int'(EV_DUMP) : int'(EV_LATCH));
      end
      send_one(0, int'(EV_STOP));
      drain();
      reg_read(REG_REC_DROPPED, dropped);
      if (records_read - read_before != 8 || dropped != 0) begin
        fail($sformatf(
             "%0d records read from a %0d-byte ring and %0d dropped, expected 8 and 0",
             records_read - read_before,
             RING_BYTES_MIN,
             dropped
             ));
      end
    end
    model_ctrl = 3'b000;
    reg_write(REG_MEAS_CTRL, 32'(model_ctrl));
    wait_cycles(20);

    // Ring and writer
    reg_write(REG_RING_SIZE, RING_BYTES);
    ring_size_now = RING_BYTES;
    host_rd = '0;
    ring_rd_now = '0;
    reg_write_refused(REG_RING_RD, RING_BYTES, CMD_BAD_ARG);
    model_ctrl = 3'b111;
    reg_write(REG_MEAS_CTRL, 32'(model_ctrl));
    reg_write_refused(REG_RING_SIZE, 32'd4096, CMD_WRITE_LOCKED);
    reg_read(REG_RING_BASE_LO, value);
    if (value != RING_BASE[31:0]) fail("RING_BASE_LO readback");

    for (int band = 0; band < NUM_BANDS; band++) begin
      enable_tic(band, longint'(sample_index[band]) + 300 + band * 1000);
    end
    reg_write_refused(REG_TIC_PERIOD, TIC_PERIOD, CMD_WRITE_LOCKED);

    // Phase 1: normal traffic with the host reading, wrapping the small ring
    host_reading = 1'b1;
    event_gap = 30;
    events_on = 1'b1;
    run_with_host(60000);

    // Phase 2: one TIC burst of every channel with the memory stalled fits in
    // the record FIFO
    events_on = 1'b0;
    wait_cycles(50);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!channel_active[ch]) send_one(ch, int'(EV_START));
    end
    drain();
    reg_read(REG_REC_DROPPED, dropped);
    memory.aw_hold = 1'b1;
    wait_cycles(20);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) send_one(ch, int'(EV_LATCH));
    wait_cycles(200);
    reg_read(REG_REC_DROPPED, value);
    if (value != dropped)
      fail($sformatf("TIC burst of %0d channels dropped %0d records", NUM_CHANNELS, value - dropped
           ));
    memory.aw_hold = 1'b0;
    drain();

    // Phase 3: long address stall under heavy traffic drops whole records,
    // and the chain keeps moving
    event_gap = 3;
    memory.aw_hold = 1'b1;
    events_on = 1'b1;
    wait_cycles(8000);
    memory.aw_hold = 1'b0;
    run_with_host(10000);
    drain();
    reg_read(REG_REC_DROPPED, value);
    if (value == dropped) fail("no record dropped during the stall");

    // Phase 4: ring full while the host does not read, with the threshold
    // interrupt armed
    threshold_now = RING_BYTES / 2;
    reg_write(REG_RING_THRESHOLD, threshold_now);
    host_reading = 1'b0;
    event_gap = 10;
    events_on = 1'b1;
    wait_cycles(20000);
    events_on = 1'b0;
    wait_cycles(500);
    reg_write(REG_RING_THRESHOLD, 32'd0);
    wait_cycles(10);
    threshold_now = 0;
    host_reading = 1'b1;
    events_on = 1'b1;
    run_with_host(10000);
    drain();

    // Phase 5: an error response stops the writer stop_cycle software clears it
    memory.error_countdown = 5;
    event_gap = 15;
    events_on = 1'b1;
    wait (axi_error_irq > 0);
    wait_cycles(3000);
    reg_read(REG_REC_STATUS, value);
    if (value[0] != 1'b1 || value[3:2] != 2'b10)
      fail($sformatf("REC_STATUS %h after an error response", value));
    host_read_ring();
    reg_write(REG_REC_STATUS, 32'd1);
    wait_cycles(200);
    reg_read(REG_REC_STATUS, value);
    if (value[0] != 1'b0) fail("writer did not resume after the status was cleared");
    run_with_host(20000);

    // Phase 6: a jump of the sample index over several TICs
    events_on = 1'b0;
    wait_cycles(100);
    wait_away_from_tics(100);
    for (int band = 0; band < NUM_BANDS; band++) begin
      tic_jump_window[band] = 1'b1;
      timebase_gen[band] = timebase_gen[band] + 1'b1;
    end
    @(negedge clk);
    for (int band = 0; band < NUM_BANDS; band++) jump_over_tics(band);
    wait_cycles(400);
    for (int band = 0; band < NUM_BANDS; band++) tic_jump_window[band] = 1'b0;
    events_on = 1'b1;
    run_with_host(30000);
    drain();

    // Phase 7: threshold reached exactly, on an empty ring with dump records
    // of eight words
    for (int ch = 0; ch < 4; ch++) begin
      if (!channel_active[ch]) send_one(ch, int'(EV_START));
    end
    drain();
    wait_away_from_tics(400);
    host_read_ring();
    threshold_now = 3 * 64;
    reg_write(REG_RING_THRESHOLD, threshold_now);
    host_reading = 1'b0;
    for (int record = 0; record < 4; record++) begin
      send_one(record, int'(EV_DUMP));
      wait_cycles(100);
    end
    reg_write(REG_RING_THRESHOLD, 32'd0);
    threshold_now = 0;
    host_reading  = 1'b1;

    // Phase 8: room for a record is counted with one word left free. RING_RD
    // is moved by hand so that an 8-word record first lacks one word, then
    // fits exactly.
    drain();
    wait_away_from_tics(800);
    host_read_ring();
    host_reading = 1'b0;
    reg_read(REG_RING_WR, ring_wr_before);
    reg_write(REG_RING_RD, (ring_wr_before + 8 * 8) % RING_BYTES);
    send_one(0, int'(EV_DUMP));
    wait_cycles(300);
    reg_read(REG_RING_WR, value);
    if (value != ring_wr_before)
      fail($sformatf("record written with only its own length free, RING_WR %0d", value));
    reg_write(REG_RING_RD, (ring_wr_before + 9 * 8) % RING_BYTES);
    wait_cycles(300);
    reg_read(REG_RING_WR, value);
    if (value != (ring_wr_before + 8 * 8) % RING_BYTES)
      fail($sformatf(
           "record not written with one word to spare, RING_WR %0d from %0d", value, ring_wr_before
           ));
    reg_write(REG_RING_RD, host_rd);
    host_reading = 1'b1;

    // Phase 9: TIC_CTRL cleared after a pass. The passed TIC stays in the
    // lane view while a lane could still run its block, and its header is
    // written.
    host_reading = 1'b1;
    event_gap = 30;
    events_on = 1'b1;
    for (int band = 0; band < NUM_BANDS; band++) begin
      wait_tic_pass(band);
      wait_cycles($urandom_range(10, 3000));
      disable_tic(band);
      run_past_last_tic(band);
      enable_tic(band, base_ahead(band, 1));
    end

    // Phase 10: a restart after a pass, with the new TIC 0 in block W + 1 or
    // W + 2. The view shows the passed TIC and the new sequence together.
    for (int round = 0; round < 3; round++) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        longint base;
        wait_tic_pass(band);
        wait_cycles($urandom_range(300, 3000));
        disable_tic(band);
        base = base_ahead(band, 1 + round % 2);
        enable_tic(band, base);
      end
      for (int band = 0; band < NUM_BANDS; band++) run_past_last_tic(band);
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (views_with_two[band] == 0) fail($sformatf("band %0d: view never held two TICs", band));
    end

    // Phase 11: a restart with a new period from 0 to 60 cycles after a
    // pass, while the chain keeps the former busy. Every header of the old
    // sequence takes its own count. The pass is TIC 1 or later, so that the
    // TIC before the last restart has left the lanes' range.
    event_gap = 8;
    for (int round = 0; round < 4; round++) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        longint base;
        longint period;
        do wait_tic_pass(band); while (model_tic_num[band] < 2);
        wait_cycles($urandom_range(0, 60));
        disable_tic(band);
        period = longint'(TIC_PERIOD) + longint'($urandom_range(0, 400)) - 200;
        base   = base_ahead(band, $urandom_range(1, 3));
        enable_tic(band, base, period);
      end
      run_with_host(2000);
    end
    events_on = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (early_restarts[band] == 0)
        fail($sformatf("band %0d: no restart before the header of a passed TIC", band));
    end

    // Phase 12: restarts that the view could not serve are refused. Right
    // after a pass the index is held, so that W is still the block of the
    // passed TIC, and a base in that block must get START_LATE. A second
    // restart while the TIC moved aside by the first is in view, and the new
    // sequence has passed a TIC too, must get BUSY until that TIC leaves.
    for (int band = 0; band < NUM_BANDS; band++) begin
      longint passed_block;
      longint base;
      disable_tic(band);
      run_past_last_tic(band);
      enable_tic(band, base_ahead(band, 1));
      wait_tic_pass(band);
      index_hold   = 1'b1;
      passed_block = model_last_tic[band] >>> BLOCK_SHIFT;
      if (longint'(writer_block[band]) != passed_block)
        fail($sformatf(
             "band %0d: W %0d is not the passed TIC's block %0d",
             band,
             writer_block[band],
             passed_block
             ));
      disable_tic(band);
      base = passed_block * BLOCK_SAMPLES + BLOCK_SAMPLES - 1;
      write_base(band, base);
      reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_START_LATE);
      index_hold = 1'b0;
      enable_tic(band, base_ahead(band, 1));
      wait_tic_pass(band);
      disable_tic(band);
      base = base_ahead(band, 2);
      write_base(band, base);
      reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_BUSY);

      // The TIC moved aside leaves the range once the index, not W, is in
      // block B + 17. The index is held in block B + 16 and then 8 samples
      // into block B + 17, where W is still in block B + 16.
      hold_index_from(band, (passed_block + 16) * BLOCK_SAMPLES + 200);
      write_base(band, base_ahead(band, 2));
      reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_BUSY);
      hold_index_from(band, (passed_block + 17) * BLOCK_SAMPLES + 8);
      if (longint'(writer_block[band]) != passed_block + 16)
        fail($sformatf("band %0d: W %0d, expected %0d", band, writer_block[band], passed_block + 16));
      enable_tic(band, base_ahead(band, 1));
      index_hold = 1'b0;
      wait_tic_pass(band);
      run_past_last_tic(band);
    end

    // Phase 13: a clear while a passed TIC waits for its header slot. The tap
    // is held from a pass until the next TIC has passed, so that the header
    // of the first waits. The second is counted after the clear, once the tap
    // is let go, and until then a restart gets START_LATE on its block and
    // BUSY above it.
    event_gap = 30;
    events_on = 1'b1;
    for (int band = 0; band < NUM_BANDS; band++) begin
      longint counted;
      int first_id;
      wait_tic_pass(band);
      tap_hold[band] = 1'b1;
      first_id = passed_tics[band].size() - 1;
      if (passed_tics[band][first_id].tap_cycle >= 0)
        fail($sformatf("band %0d: the tap reached TIC %0d before it was held", band, model_tic_num[band] - 1));
      counted = model_tic_num[band];
      run_to_tic_pass(band);
      clear_with_tic_waiting(band, counted, first_id);
    end

    // Phase 14: a restart whose TIC 0 is passed while the restart still
    // waits at the tap for the header of the TIC before it, then a clear.
    // TIC 0 is counted after the clear once the tap is let go, and until then
    // a second restart gets START_LATE on the block of TIC 0 and BUSY above.
    for (int band = 0; band < NUM_BANDS; band++) begin
      int first_id;
      do wait_tic_pass(band); while (model_tic_num[band] < 2);
      tap_hold[band] = 1'b1;
      first_id = passed_tics[band].size() - 1;
      disable_tic(band);
      enable_tic(band, base_ahead(band, 1));
      run_to_tic_pass(band);
      clear_with_tic_waiting(band, 0, first_id);
    end

    // Phase 15: a jump of the index over three TICs, followed at once by a
    // clear and a write of another period. The TICs jumped are counted one by
    // one after the clear, and their headers hold their samples on the old
    // period.
    for (int band = 0; band < NUM_BANDS; band++) begin
      longint passed;
      int first_id;
      wait_away_from_tics(100);
      passed = model_tic_num[band];
      first_id = passed_tics[band].size();
      tic_jump_window[band] = 1'b1;
      jump_over_tics(band);
      while (model_tic_num[band] < passed + 3) @(negedge clk);
      disable_tic(band);
      reg_write(REG_TIC_PERIOD + MEAS_BAND_STRIDE * 16'(band), TIC_PERIOD + 32'd1000);
      if (longint'(tic_count[band]) >= passed + 3)
        fail($sformatf("band %0d: every TIC jumped counted before the clear", band));
      wait_tic_count(band, passed + 3, 2000);
      wait_cycles(400);
      tic_jump_window[band] = 1'b0;
      check_tic_headers(band, first_id, 3);
      run_past_last_tic(band);
      enable_tic(band, base_ahead(band, 1));
    end
    events_on = 1'b0;

    // Phase 16: bases in block W behind the tap, from 0 samples to the most
    // that W allows, with the index held or moving, then bases around the
    // end of a jump
    for (int band = 0; band < NUM_BANDS; band++) begin
      disable_tic(band);
      writer_lag[band] = TAP_LAG + TAP_LAG_STEP * band + 1 + TAP_TO_WRITER;
      tic_behind_tap(band, 0, 1'b1);
      tic_behind_tap(band, 1, 1'b1);
      tic_behind_tap(band, 255, 1'b1);
      tic_behind_tap(band, 255 + TAP_TO_WRITER, 1'b1);
      tic_behind_tap(band, $urandom_range(2, 254), 1'b1);
      tic_behind_tap(band, 2, 1'b0);
      tic_behind_tap(band, 252 + TAP_TO_WRITER, 1'b0);
      tic_behind_tap(band, $urandom_range(3, 251 + TAP_TO_WRITER), 1'b0);
      tic_after_jump(band);
      writer_lag[band] = WRITER_LAG;
      enable_tic(band, base_ahead(band, 1));
      wait_tic_pass(band);
      run_past_last_tic(band);
    end

    check_accounting(dropped);
    if (drops_irq == 0) fail("no drop interrupt");
    if (axi_error_irq != 1) fail($sformatf("%0d AXI error interrupts", axi_error_irq));
    if (threshold_expected.size() < 3) fail("pointer hardly moved");
    begin
      int expected_pulses;
      expected_pulses = threshold_moves();
      if (expected_pulses == 0) fail("threshold never reached");
      if (expected_pulses != threshold_pulses) begin
        fail($sformatf("%0d threshold interrupts, expected %0d", threshold_pulses, expected_pulses
             ));
      end
    end
    if (memory.errors != 0)
      fail($sformatf("%0d write protocol errors at the memory", memory.errors));
    if (bursts_split == 0) fail("no burst ended at a 4 KB boundary");
    if (tics_blanked == 0) fail("no TIC record with flagged samples");
    if (burst_beats_max < 9) fail("no burst carried more than one record");
    for (int kind = 1; kind <= 5; kind++) begin
      if (kind != 4 && count_by_type[kind] == 0)
        fail($sformatf("no record of type %0d read", kind));
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (behind_cases[band] != 9 || notch_checks[band] != 9)
        fail($sformatf(
             "band %0d: %0d bases behind the tap, %0d notch flags checked",
             band,
             behind_cases[band],
             notch_checks[band]
             ));
    end

    // TIC enable against the writer block W. The index is held 13 samples
    // into block k + 1, so the writer, 32 samples behind, is in block k. The
    // index gets there in steps, since a jump would refuse every base below
    // it.
    model_ctrl = 3'b000;
    reg_write(REG_MEAS_CTRL, 32'(model_ctrl));
    for (int band = 0; band < NUM_BANDS; band++) disable_tic(band);
    for (int band = 0; band < NUM_BANDS; band++) begin
      longint writer;
      longint base;
      index_hold = 1'b0;
      do @(negedge clk); while (sample_index[band][BLOCK_SHIFT-1:0] != 13);
      index_hold = 1'b1;
      wait_cycles(4);
      writer = (longint'(sample_index[band]) - writer_lag[band]) >>> BLOCK_SHIFT;
      if (writer != longint'(writer_block[band]) || (longint'(sample_index[band]) >>> BLOCK_SHIFT) != writer + 1)
        fail($sformatf("band %0d index %0d not one block ahead of W", band, sample_index[band]));
      base = writer * BLOCK_SAMPLES - 1;
      write_base(band, base);
      reg_write_refused(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), 32'd1, CMD_START_LATE);
      enable_tic(band, writer * BLOCK_SAMPLES, model_tic_period[band]);
      reg_read(REG_TIC_CTRL + MEAS_BAND_STRIDE * 16'(band), value);
      if (value != 32'd1) fail($sformatf("band %0d TIC not enabled on a base in block W", band));
      disable_tic(band);
    end
    index_hold = 1'b0;

    $display(
        "records read %0d, dropped %0d, events %0d, bursts %0d (longest %0d beats), chain held at most %0d cycles, %0d TIC records with flagged samples",
        records_read, dropped, events_sent, bursts_total, burst_beats_max, chain_wait_max,
        tics_blanked);
    for (int band = 0; band < NUM_BANDS; band++)
    $display(
        "band %0d: lane view checked %0d times, %0d with two TICs, %0d restarts before a header, %0d counts that waited, %0d bases behind the tap",
        band,
        view_checks[band],
        views_with_two[band],
        early_restarts[band],
        counts_waited[band],
        behind_cases[band]
    );
    finish_verdict();
  end

endmodule
