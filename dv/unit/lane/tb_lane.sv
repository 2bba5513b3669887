// Correlator lane testbench: scheduler, ring and TIC models around one lane
`timescale 1ns / 1ps

module tb_lane;
  import jsh_pkg::*;
  import lane_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int BLOCK_WORDS = BLOCK_SAMPLES / SAMPLES_PER_WORD;
  localparam int MAX_CHANNELS = 16;
  localparam real CHIP_RATE_HZ = 511.0e3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;

  // Lane ports
  logic disp_valid;
  dispatch_t disp;
  logic disp_ready;
  logic wb_valid;
  writeback_t wb;
  logic wb_ready;
  logic [NUM_BANDS-1:0] rd_valid;
  logic [NUM_BANDS-1:0][$clog2(RING_WORDS)-1:0] rd_addr;
  logic [NUM_BANDS-1:0] rd_ready;
  logic [NUM_BANDS-1:0] rd_data_valid;
  logic [NUM_BANDS-1:0][RING_WORD_W-1:0] rd_data;
  logic [NUM_BANDS-1:0][SAMPLES_PER_WORD-1:0] rd_flags;
  block_t [NUM_BANDS-1:0] writer_block;
  tic_next_t [NUM_BANDS-1:0] tic_next;
  logic [UPDATE_DELAY_W-1:0] update_delay;
  logic ev_valid;
  event_t ev;
  logic ev_ready;

  jsh_corr_lane #(
      .LANE(0)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_disp_valid   (disp_valid),
      .i_disp         (disp),
      .o_disp_ready   (disp_ready),
      .o_wb_valid     (wb_valid),
      .o_wb           (wb),
      .i_wb_ready     (wb_ready),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_ready     (rd_ready),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .i_rd_flags     (rd_flags),
      .i_writer_block (writer_block),
      .i_tic_next     (tic_next),
      .i_update_delay (update_delay),
      .o_ev_valid     (ev_valid),
      .o_ev           (ev),
      .i_ev_ready     (ev_ready)
  );

  // Test state
  string test_name;
  int errors = 0;
  longint cycle = 0;
  int ev_ready_pct = 100;
  int wb_ready_pct = 100;
  bit ready_hold_low = 0;

  // Ring of each band: frame position of the lane's slot in each bank
  logic [RING_WORD_W-1:0] ring_mem[NUM_BANDS][RING_WORDS];
  logic [SAMPLES_PER_WORD-1:0] ring_flag_mem[NUM_BANDS][RING_WORDS];
  int frame = 0;
  int bank_slot[NUM_BANDS][2];

  typedef struct packed {
    logic valid;
    logic [RING_WORD_W-1:0] data;
    logic [SAMPLES_PER_WORD-1:0] flags;
  } ring_return_t;

  ring_return_t ring_pipe[NUM_BANDS][RING_RD_LATENCY];
  tic_plan_t tic_plan[NUM_BANDS];

  // Channels as the scheduler sees them
  typedef struct {
    bit active;
    bit on_lane;
    ch_ctx_t ctx;
    block_t next_block;
    longint unsigned carr_total;
    logic [127:0] code_total;
    int blocks_run;
  } chan_state_t;

  chan_state_t chans[MAX_CHANNELS];
  chan_model models[MAX_CHANNELS];
  int num_chans = 0;

  // Dispatched blocks in order
  typedef struct {
    int chan;
    block_t block;
    int band;
    int reads;
    bit late;
    int first_late_word;
    ch_ctx_t expect_ctx;
    bit expect_dump;
    block_t expect_gate_block;
    longint dispatch_cycle;
  } block_rec_t;

  block_rec_t recs[$];
  int rec_base = 0;
  int read_rec = 0;
  int wb_rec = 0;

  typedef struct {
    int rec;
    event_t ev;
  } exp_event_t;

  exp_event_t exp_events[$];

  // Statistics
  int dispatched = 0;
  int wb_count = 0;
  int ev_count = 0;
  int abandons = 0;
  int abandons_mid = 0;
  int lag_stops = 0;
  int dumps_at_offset[int];
  int latches_at_offset[int];
  int latches_at_sample[longint];
  int ties = 0;
  int blanked_dumps = 0;
  int blanked_halves = 0;
  longint wb_cycles[$];
  event_t last_event_of_chan[MAX_CHANNELS];
  bit have_last_event[MAX_CHANNELS];

  function automatic void fail(string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
  endfunction

  // Stimulus helpers
  function automatic logic [31:0] code_word_for(real sample_rate_hz, real doppler_factor);
    real value = CHIP_RATE_HZ * doppler_factor / sample_rate_hz * 4294967296.0;
    return 32'(longint'(value));
  endfunction

  function automatic logic [31:0] random_carr_word();
    return $urandom();
  endfunction

  function automatic int add_channel(int band, slot_idx_t slot, ch_mode_e mode, logic [15:0] half, block_t start_block,
                                     int chip, logic [31:0] code_frac, logic [31:0] carr_frac,
                                     nco_words_t words);
    int id = num_chans;
    ch_cfg_t cfg;
    gen_t gen = gen_t'($urandom());
    cfg.band = band[BAND_W-1:0];
    cfg.slot = slot;
    cfg.profile = PROFILE_W'($urandom_range(NUM_PROFILES - 1));
    cfg.mode = mode;
    cfg.half_spacing = half;
    models[id] = new(ch_t'(id + 3), gen, cfg, carr_frac, chip, code_frac);
    chans[id].active = 1;
    chans[id].on_lane = 0;
    chans[id].next_block = start_block;
    chans[id].ctx = '0;
    chans[id].ctx.cfg = cfg;
    chans[id].ctx.gen = gen;
    chans[id].ctx.nco = models[id].nco_struct();
    chans[id].ctx.words = words;
    chans[id].carr_total = carr_frac;
    chans[id].code_total = (128'(chip) << 32) + 128'(code_frac);
    chans[id].blocks_run = 0;
    have_last_event[id] = 0;
    num_chans++;
    return id;
  endfunction

  function automatic void restart_channel(int id, block_t start_block);
    ch_cfg_t cfg = chans[id].ctx.cfg;
    gen_t gen = chans[id].ctx.gen + 1'b1;
    int chip = $urandom_range(510);
    logic [31:0] code_frac = $urandom();
    logic [31:0] carr_frac = $urandom();
    models[id] = new(ch_t'(id + 3), gen, cfg, carr_frac, chip, code_frac);
    chans[id].active = 1;
    chans[id].on_lane = 0;
    chans[id].next_block = start_block;
    chans[id].ctx.gen = gen;
    chans[id].ctx.nco = models[id].nco_struct();
    chans[id].ctx.acc = '0;
    chans[id].ctx.blank = '0;
    chans[id].carr_total = carr_frac;
    chans[id].code_total = (128'(chip) << 32) + 128'(code_frac);
    have_last_event[id] = 0;
  endfunction

  // Writer: block W becomes the block being written and overwrites block W - 16
  task automatic advance_writer(int band);
    block_t next = writer_block[band] + 1'b1;
    for (int word = 0; word < BLOCK_WORDS; word++) begin
      ring_mem[band][int'(next[3:0])*BLOCK_WORDS+word] <= ring_word(band, longint'(next), word);
      ring_flag_mem[band][int'(next[3:0])*BLOCK_WORDS+word] <= ring_flags(band, longint'(next), word);
    end
    writer_block[band] <= next;
  endtask

  task automatic init_ring(int band, block_t start);
    for (longint block = longint'(start) - RING_BLOCKS + 1; block <= longint'(start); block++) begin
      for (int word = 0; word < BLOCK_WORDS; word++) begin
        ring_mem[band][int'(block%RING_BLOCKS)*BLOCK_WORDS+word] = ring_word(band, block, word);
        ring_flag_mem[band][int'(block%RING_BLOCKS)*BLOCK_WORDS+word] = ring_flags(band, block, word);
      end
    end
    writer_block[band] = start;
  endtask

  // TICs seen by the lane: the next TIC at or after block W - 16, and the
  // last one before a restart while it is at or after that block
  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      longint unsigned sample;
      longint unsigned number;
      longint unsigned from;
      from = (writer_block[band] >= RING_BLOCKS) ? longint'(writer_block[band] - RING_BLOCKS) * BLOCK_SAMPLES : 0;
      tic_next[band] = '0;
      if (tic_at_or_after(tic_plan[band], from, sample, number)) begin
        tic_next[band].current.valid = 1'b1;
        tic_next[band].current.num = number[31:0];
        tic_next[band].current.sample = sample[SAMPLE_IDX_W-1:0];
      end
      if (tic_plan[band].earlier_valid && tic_plan[band].earlier_sample >= from) begin
        tic_next[band].earlier.valid = 1'b1;
        tic_next[band].earlier.num = tic_plan[band].earlier_number[31:0];
        tic_next[band].earlier.sample = tic_plan[band].earlier_sample[SAMPLE_IDX_W-1:0];
      end
    end
  end

  // Ring: fixed frame, data at the read latency
  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      rd_ready[band] = (frame == bank_slot[band][rd_addr[band][0]]);
      rd_data_valid[band] = ring_pipe[band][RING_RD_LATENCY-1].valid;
      rd_data[band] = ring_pipe[band][RING_RD_LATENCY-1].data;
      rd_flags[band] = ring_pipe[band][RING_RD_LATENCY-1].flags;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    frame <= (frame + 1) % 8;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int stage = RING_RD_LATENCY - 1; stage > 0; stage--) begin
        ring_pipe[band][stage] <= ring_pipe[band][stage-1];
        if (!rst_n) ring_pipe[band][stage].valid <= 1'b0;
      end
      ring_pipe[band][0].valid <= rst_n && rd_valid[band] && rd_ready[band];
      ring_pipe[band][0].data  <= ring_mem[band][rd_addr[band]];
      ring_pipe[band][0].flags <= ring_flag_mem[band][rd_addr[band]];
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Ready on events and write-back
  always @(posedge clk) begin
    ev_ready <= !ready_hold_low && ($urandom_range(99) < ev_ready_pct);
    wb_ready <= !ready_hold_low && ($urandom_range(99) < wb_ready_pct);
  end

  // Read monitor: 32 reads per dispatched block, in dispatch order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (rd_valid[band] && rd_ready[band]) begin
          automatic int index = read_rec - rec_base;
          if (index < 0 || index >= recs.size()) begin
            fail("ring read with no dispatched block");
          end else begin
            automatic int word = recs[index].reads;
            logic [$clog2(RING_WORDS)-1:0] expect_addr;
            expect_addr = {recs[index].block[3:0], 5'(word)};
            if (recs[index].band != band || rd_addr[band] != expect_addr) begin
              fail($sformatf("ring read band %0d addr %0d, expected band %0d addr %0d", band, rd_addr[band],
                             recs[index].band, expect_addr));
            end
            if (writer_block[band] >= recs[index].block + RING_BLOCKS && !recs[index].late) begin
              recs[index].late = 1;
              recs[index].first_late_word = word;
            end
            recs[index].reads++;
            if (recs[index].reads == BLOCK_WORDS) read_rec++;
          end
        end
      end
    end
  end

  // Event monitor
  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) begin
      ev_count++;
      while (exp_events.size() > 0 && recs[exp_events[0].rec-rec_base].late) begin
        void'(exp_events.pop_front());
      end
      if (exp_events.size() == 0) begin
        fail($sformatf("unexpected event kind %0d ch %0d sample %0d", ev.kind, ev.ch, ev.sample));
      end else begin
        automatic exp_event_t expect_ev = exp_events.pop_front();
        if (ev !== expect_ev.ev) begin
          fail($sformatf("event mismatch: got kind %0d ch %0d sample %0d epoch %0d apply %0d, expected kind %0d ch %0d sample %0d epoch %0d apply %0d",
                         ev.kind, ev.ch, ev.sample, ev.epoch, ev.apply_block, expect_ev.ev.kind,
                         expect_ev.ev.ch, expect_ev.ev.sample, expect_ev.ev.epoch, expect_ev.ev.apply_block));
          if (ev.payload !== expect_ev.ev.payload) $display("  payload got %h\n  expected    %h", ev.payload, expect_ev.ev.payload);
          if (ev.blank !== expect_ev.ev.blank) $display("  blank got %p\n  expected %p", ev.blank, expect_ev.ev.blank);
        end else begin
          automatic int id = int'(ev.ch) - 3;
          if (ev.kind == EV_DUMP) dumps_at_offset[int'(ev.sample[7:0])]++;
          if (ev.kind == EV_DUMP && (ev.blank.first_blanked != 0 || ev.blank.second_blanked != 0)) blanked_dumps++;
          if (ev.kind == EV_DUMP && ((ev.blank.first_samples != 0 && ev.blank.first_blanked == ev.blank.first_samples) ||
              (ev.blank.second_samples != 0 && ev.blank.second_blanked == ev.blank.second_samples))) begin
            blanked_halves++;
          end
          if (ev.kind == EV_LATCH) latches_at_offset[int'(ev.sample[7:0])]++;
          if (ev.kind == EV_LATCH) latches_at_sample[longint'(ev.sample)]++;
          if (have_last_event[id] && last_event_of_chan[id].sample == ev.sample &&
              last_event_of_chan[id].kind == EV_DUMP && ev.kind == EV_LATCH) begin
            ties++;
          end
          last_event_of_chan[id] = ev;
          have_last_event[id] = 1;
        end
      end
    end
  end

  // Write-back monitor
  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) begin
      automatic int index = wb_rec - rec_base;
      wb_count++;
      wb_cycles.push_back(cycle);
      if (index < 0 || index >= recs.size()) begin
        fail("write-back with no dispatched block");
      end else begin
        automatic block_rec_t rec = recs[index];
        automatic int id = rec.chan;
        wb_rec++;
        if (rec.reads != BLOCK_WORDS) fail($sformatf("write-back after %0d ring reads", rec.reads));
        foreach (exp_events[k]) begin
          if (exp_events[k].rec <= wb_rec - 1 && !recs[exp_events[k].rec-rec_base].late) begin
            fail($sformatf("write-back of block %0d before its events", rec.block));
            break;
          end
        end
        if (wb.ch != models[id].ch || wb.block != rec.block) begin
          fail($sformatf("write-back of ch %0d block %0d, expected ch %0d block %0d", wb.ch, wb.block,
                         models[id].ch, rec.block));
        end
        if (wb.abandoned != rec.late) begin
          fail($sformatf("write-back abandoned %0d, ring reads late %0d (block %0d)", wb.abandoned, rec.late,
                         rec.block));
        end
        chans[id].on_lane = 0;
        if (rec.late) begin
          abandons++;
          if (rec.first_late_word > 0) abandons_mid++;
          chans[id].active = 0;
        end else begin
          logic [63:0] carr_seen;
          logic [127:0] code_seen;
          automatic bit gate_expect = rec.expect_dump && (rec.expect_ctx.cfg.mode == MODE_CLOSED);
          if (wb.ctx !== rec.expect_ctx) begin
            fail($sformatf("write-back context of ch %0d block %0d differs from the model", wb.ch, wb.block));
            $display("  nco got %p\n  expected %p", wb.ctx.nco, rec.expect_ctx.nco);
            $display("  acc got %p\n  expected %p", wb.ctx.acc, rec.expect_ctx.acc);
            $display("  blank got %p\n  expected %p", wb.ctx.blank, rec.expect_ctx.blank);
          end
          if (wb.gate_arm != gate_expect || (gate_expect && wb.gate_block != rec.expect_gate_block)) begin
            fail($sformatf("gate arm %0d block %0d, expected %0d block %0d", wb.gate_arm, wb.gate_block,
                           gate_expect, rec.expect_gate_block));
          end

          // Phase equals the integral of the commanded words
          carr_seen = {wb.ctx.nco.carr_cycles, wb.ctx.nco.carr_frac};
          code_seen = ((128'(wb.ctx.nco.epoch) * 511 + 128'(wb.ctx.nco.chip)) << 32) + 128'(wb.ctx.nco.code_frac);
          if (carr_seen != chans[id].carr_total) fail($sformatf("carrier phase %h, integral %h", carr_seen, chans[id].carr_total));
          if (code_seen != chans[id].code_total) fail($sformatf("code phase %h, integral %h", code_seen, chans[id].code_total));

          chans[id].ctx = wb.ctx;
          chans[id].next_block = wb.block + 1'b1;
          chans[id].blocks_run++;
        end
      end
    end
  end

  // Scheduler model
  int rr_next = 0;
  int word_change_pct = 30;
  int lag_guard_on = 1;
  real sample_rate_hz[NUM_BANDS];

  function automatic nco_words_t changed_words(nco_words_t words, int band);
    nco_words_t result = words;
    case ($urandom_range(2))
      0: result.carr_word = $urandom();
      1: result.carr_word = words.carr_word + 32'($signed($urandom_range(2000)) - 1000);
      default: result.carr_word = words.carr_word;
    endcase
    result.code_word = code_word_for(sample_rate_hz[band], 1.0 + (real'($urandom_range(2000)) - 1000.0) * 1.0e-7);
    return result;
  endfunction

  function automatic int pick_channel();
    for (int step = 0; step < num_chans; step++) begin
      automatic int id = (rr_next + step) % num_chans;
      automatic int band = int'(chans[id].ctx.cfg.band);
      if (!chans[id].active || chans[id].on_lane) continue;
      if (chans[id].next_block >= writer_block[band]) continue;
      if (lag_guard_on && chans[id].next_block + LAG_GUARD_BLOCKS < writer_block[band]) begin
        chans[id].active = 0;
        lag_stops++;
        continue;
      end
      rr_next = (id + 1) % num_chans;
      return id;
    end
    return -1;
  endfunction

  task automatic dispatch_one(int id);
    block_rec_t rec;
    event_t events[$];
    automatic int band = int'(chans[id].ctx.cfg.band);
    block_t block = chans[id].next_block;
    ch_ctx_t ctx = chans[id].ctx;
    if (chans[id].blocks_run > 0 && $urandom_range(99) < word_change_pct) begin
      ctx.words = changed_words(ctx.words, band);
    end
    chans[id].ctx = ctx;

    models[id].run_block(longint'(block), ctx.words, tic_plan[band], int'(update_delay), events);

    rec.chan = id;
    rec.block = block;
    rec.band = band;
    rec.reads = 0;
    rec.late = 0;
    rec.first_late_word = -1;
    rec.expect_ctx = ctx;
    rec.expect_ctx.nco = models[id].nco_struct();
    rec.expect_ctx.acc = models[id].acc_struct();
    rec.expect_ctx.blank = models[id].blank_struct();
    rec.expect_dump = 0;
    rec.expect_gate_block = '0;
    rec.dispatch_cycle = cycle;
    foreach (events[k]) begin
      exp_event_t entry;
      entry.rec = rec_base + recs.size();
      entry.ev = events[k];
      exp_events.push_back(entry);
      if (events[k].kind == EV_DUMP) begin
        rec.expect_dump = 1;
        rec.expect_gate_block = events[k].apply_block;
      end
    end
    recs.push_back(rec);

    chans[id].carr_total = chans[id].carr_total + BLOCK_SAMPLES * {{32{ctx.words.carr_word[31]}}, ctx.words.carr_word};
    chans[id].code_total = chans[id].code_total + BLOCK_SAMPLES * 128'(ctx.words.code_word);
    chans[id].on_lane = 1;

    disp.ch <= models[id].ch;
    disp.block <= block;
    disp.ctx <= ctx;
    disp_valid <= 1'b1;
    dispatched++;
  endtask

  // One scheduler step per cycle, up to a dispatch budget
  int dispatch_budget = 0;
  bit scheduler_on = 0;

  always @(posedge clk) begin
    if (rst_n && scheduler_on) begin
      if (disp_valid && disp_ready) begin
        disp_valid <= 1'b0;
      end
      if ((!disp_valid || disp_ready) && dispatched < dispatch_budget) begin
        automatic int id = pick_channel();
        if (id >= 0) dispatch_one(id);
      end
    end
  end

  // Writer pacing
  int writer_period[NUM_BANDS];
  int writer_count[NUM_BANDS];
  bit writer_on = 0;
  bit writer_follow = 0;

  always @(posedge clk) begin
    if (rst_n && writer_on) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (writer_follow) begin
          automatic block_t lowest = '1;
          for (int id = 0; id < num_chans; id++) begin
            if (chans[id].active && int'(chans[id].ctx.cfg.band) == band && chans[id].next_block < lowest) begin
              lowest = chans[id].next_block;
            end
          end
          if (lowest != '1 && writer_block[band] < lowest + 3) advance_writer(band);
        end else if (writer_count[band] + 1 >= writer_period[band]) begin
          writer_count[band] <= 0;
          advance_writer(band);
        end else begin
          writer_count[band] <= writer_count[band] + 1;
        end
      end
    end
  end

  task automatic advance_writer_by(int band, int blocks);
    for (int step = 0; step < blocks; step++) begin
      @(posedge clk);
      advance_writer(band);
    end
  endtask

  task automatic wait_idle(int limit);
    automatic int waited = 0;
    while ((wb_rec - rec_base) < recs.size() || disp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("lane did not drain");
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_lane();
    rst_n <= 1'b0;
    disp_valid <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check_drained();
    while (exp_events.size() > 0 && recs[exp_events[0].rec-rec_base].late) void'(exp_events.pop_front());
    if (exp_events.size() != 0) fail($sformatf("%0d expected events never came", exp_events.size()));
    if ((wb_rec - rec_base) != recs.size()) fail($sformatf("%0d write-backs missing", recs.size() - (wb_rec - rec_base)));
  endtask

  function automatic void set_frame(bit worst_case);
    for (int band = 0; band < NUM_BANDS; band++) begin
      bank_slot[band][0] = $urandom_range(7);
      bank_slot[band][1] = worst_case ? bank_slot[band][0] : $urandom_range(7);
    end
  endfunction

  // Scenarios
  task automatic run_random();
    automatic int chans_wanted = (NUM_BANDS > 1) ? 6 : 4;
    block_t start = 40;
    set_frame($urandom_range(1));
    ev_ready_pct = $urandom_range(30, 100);
    wb_ready_pct = $urandom_range(30, 100);
    update_delay = UPDATE_DELAY_W'($urandom());
    for (int band = 0; band < NUM_BANDS; band++) begin
      real rates[5] = '{8.0e6, 16.368e6, 20.0e6, 40.0e6, 0.0};
      sample_rate_hz[band] = rates[$urandom_range(4)];
      if (sample_rate_hz[band] == 0.0) sample_rate_hz[band] = 8.0e6 + real'($urandom_range(32000)) * 1.0e3;
      init_ring(band, start);
      tic_plan[band].valid = 1;
      tic_plan[band].period = $urandom_range(4352, 9000);
      tic_plan[band].base = longint'(start - 8) * BLOCK_SAMPLES + $urandom_range(3000);
      writer_period[band] = 257 * chans_wanted * 3 / 2;
      writer_count[band] = 0;
    end
    for (int id = 0; id < chans_wanted; id++) begin
      automatic int band = id % NUM_BANDS;
      logic [15:0] spacings[3] = '{16'd1638, 16'd32768, 16'($urandom_range(1638, 32768))};
      nco_words_t words;
      words.carr_word = random_carr_word();
      words.code_word = code_word_for(sample_rate_hz[band], 1.0 + (real'($urandom_range(2000)) - 1000.0) * 1.0e-7);
      void'(add_channel(band, slot_idx_t'($urandom_range(13)), ch_mode_e'($urandom_range(2)), spacings[id%3],
                        start - block_t'($urandom_range(1, 8)), $urandom_range(510), $urandom(), $urandom(), words));
    end
    dispatch_budget = (NUM_BANDS > 1) ? 3000 : 2000;
    writer_on = 1;
    scheduler_on = 1;
    while (dispatched < dispatch_budget) @(posedge clk);
    wait_idle(40000);
    check_drained();
    if (lag_stops != 0) fail($sformatf("%0d channels fell behind the lag guard", lag_stops));
    if (blanked_dumps == 0) fail("no dump with flagged samples");
    if (blanked_halves == 0) fail("no dump with a wholly flagged half-epoch");
    $display("random: %0d blocks, %0d events, %0d abandons, frame slots %0d/%0d, sample rate %0.3f MHz",
             wb_count, ev_count, abandons, bank_slot[0][0], bank_slot[0][1], sample_rate_hz[0] / 1.0e6);
    $display("random: %0d dumps with flagged samples, %0d with a wholly flagged half", blanked_dumps, blanked_halves);
  endtask

  // Epochs and TICs on block edges
  task automatic run_edges();
    block_t start = 60;
    nco_words_t words;
    logic [31:0] code_word;
    automatic int edge_offsets[3] = '{0, 254, 255};
    set_frame(0);
    ev_ready_pct = 70;
    wb_ready_pct = 70;
    update_delay = 2;
    sample_rate_hz[0] = 16.368e6;
    code_word = code_word_for(sample_rate_hz[0], 1.0);
    words.code_word = code_word;
    words.carr_word = 32'h0D5A_1F37;
    for (int band = 0; band < NUM_BANDS; band++) begin
      sample_rate_hz[band] = 16.368e6;
      init_ring(band, start);
      writer_period[band] = 2500;
      writer_count[band] = 0;
    end
    writer_on = 1;
    scheduler_on = 1;

    // Three phases with the TIC on the first sample of a block, on the
    // sample after an epoch and on the last sample of a block
    for (int phase = 0; phase < 3; phase++) begin
      block_t phase_start = writer_block[0] + 1'b1;
      automatic int tic_offsets[3] = '{0, 1, 255};
      automatic int base_chan = num_chans;
      tic_plan[0].valid = 1;
      tic_plan[0].period = (phase == 0) ? 4607 : 4352 + 17 * phase;
      tic_plan[0].base = longint'(phase_start + (phase == 0 ? 1 : 0)) * BLOCK_SAMPLES + tic_offsets[phase];
      // Code position 511 chips minus (n + 1) words wraps on sample n
      for (int k = 0; k < 3; k++) begin
        automatic logic [15:0] half = (k == 1) ? 16'd32768 : 16'd1638;
        automatic longint unsigned position = 511 * FRAC_ONE - longint'(edge_offsets[k] + 1) * code_word;
        void'(add_channel(0, slot_idx_t'(k + 5 * phase), ch_mode_e'(k % 3), half, phase_start, int'(position >> 32),
                          position[31:0], $urandom(), words));
      end

      // Chip fraction exactly on the late and on the early boundary, at a chip
      // whose neighbour differs so that the boundary decides the correlation
      for (int k = 0; k < 2; k++) begin
        automatic logic [15:0] half = (phase == 1) ? 16'd32768 : 16'd1638;
        automatic longint unsigned boundary = (k == 0) ? longint'(half) << 16 : FRAC_ONE - (longint'(half) << 16);
        automatic int chip = 1;
        automatic logic [8:0] state = lfsr_after(chip, 0);
        while ((k == 0) ? (state[7] == state[6]) : (state[5] == state[6])) begin
          chip++;
          state = lfsr_after(chip, 0);
        end
        void'(add_channel(0, slot_idx_t'(3 + k), MODE_OPEN, half, phase_start, chip, boundary[31:0], $urandom(), words));
      end
      dispatch_budget = dispatched + 5 * 20;
      while (dispatched < dispatch_budget) @(posedge clk);
      wait_idle(40000);
      for (int id = base_chan; id < num_chans; id++) chans[id].active = 0;
    end
    check_drained();
    if (dumps_at_offset[1] == 0) fail("no dump on the sample after the first of a block");
    if (dumps_at_offset[255] == 0) fail("no dump on the last sample of a block");
    if (dumps_at_offset[0] == 0) fail("no dump on the first sample of a block");
    if (latches_at_offset[0] == 0 || latches_at_offset[255] == 0) fail("TIC on a block edge not latched");
    if (ties == 0) fail("no dump and latch on one sample");
    if (lag_stops != 0) fail($sformatf("%0d channels fell behind the lag guard", lag_stops));
    foreach (dumps_at_offset[offset]) $display("edges: %0d dumps at block offset %0d", dumps_at_offset[offset], offset);
    $display("edges: %0d blocks, %0d events, %0d dump-latch ties", wb_count, ev_count, ties);
  endtask

  // Writer jumps so that reads become late before and during blocks
  task automatic run_abandon();
    block_t start = 100;
    set_frame($urandom_range(1));
    ev_ready_pct = 50;
    wb_ready_pct = 50;
    update_delay = 1;
    sample_rate_hz[0] = 20.0e6;
    init_ring(0, start);
    if (NUM_BANDS > 1) init_ring(1, start);
    tic_plan[0].valid = 1;
    tic_plan[0].period = 5000;
    tic_plan[0].base = longint'(start) * BLOCK_SAMPLES;
    for (int id = 0; id < 3; id++) begin
      nco_words_t words;
      words.carr_word = random_carr_word();
      words.code_word = code_word_for(sample_rate_hz[0], 1.0);
      void'(add_channel(0, slot_idx_t'(id), MODE_CLOSED, 16'd3277, start - 13, $urandom_range(510), $urandom(),
                        $urandom(), words));
    end
    dispatch_budget = 400;
    scheduler_on = 1;
    for (int round = 0; round < 300 && dispatched < dispatch_budget; round++) begin
      repeat ($urandom_range(100, 600)) @(posedge clk);
      advance_writer_by(0, $urandom_range(1, 3));
      for (int id = 0; id < num_chans; id++) begin
        if (!chans[id].active && !chans[id].on_lane) restart_channel(id, writer_block[0] - 13);
      end
    end
    dispatch_budget = dispatched;
    wait_idle(40000);
    check_drained();
    if (abandons == 0) fail("no block was abandoned");
    if (abandons_mid == 0) fail("no block was abandoned after a clean first word");
    $display("abandon: %0d blocks, %0d abandoned (%0d after a clean first word), %0d lag-guard stops", wb_count,
             abandons, abandons_mid, lag_stops);
  endtask

  // Reset in mid-traffic, then a dispatch in the first cycle after it. A reset
  // of one cycle is low at exactly one clock edge.
  task automatic run_reset(input int length);
    block_t start = 50;
    int id;
    set_frame(0);
    ev_ready_pct = 60;
    wb_ready_pct = 60;
    update_delay = 3;
    for (int band = 0; band < NUM_BANDS; band++) begin
      sample_rate_hz[band] = 20.0e6;
      init_ring(band, start);
      tic_plan[band].valid = 1;
      tic_plan[band].period = 4352;
      tic_plan[band].base = longint'(start) * BLOCK_SAMPLES + 100;
      writer_period[band] = 2000;
      writer_count[band] = 0;
    end
    for (int k = 0; k < 4; k++) begin
      nco_words_t words;
      words.carr_word = random_carr_word();
      words.code_word = code_word_for(sample_rate_hz[0], 1.0);
      void'(add_channel(k % NUM_BANDS, slot_idx_t'(k), MODE_CLOSED, 16'd8192, start - 4, $urandom_range(510),
                        $urandom(), $urandom(), words));
    end
    dispatch_budget = 1000;
    writer_on = 1;
    scheduler_on = 1;
    repeat ($urandom_range(3000, 8000)) @(posedge clk);

    // The short reset meets an event or write-back that the chain holds back
    if (length == 1) begin
      ready_hold_low = 1;
      do @(posedge clk); while (!wb_valid && !ev_valid);
    end

    scheduler_on = 0;
    rst_n <= 1'b0;
    disp_valid <= 1'b0;
    repeat (length) @(posedge clk);
    recs.delete();
    exp_events.delete();
    rec_base = 0;
    read_rec = 0;
    wb_rec = 0;
    for (int k = 0; k < num_chans; k++) restart_channel(k, writer_block[k%NUM_BANDS] - 2);
    id = pick_channel();
    ready_hold_low = 0;
    rst_n <= 1'b1;
    dispatch_one(id);
    @(posedge clk);
    if (!disp_ready) fail("dispatch not taken in the first cycle after reset");
    scheduler_on = 1;
    dispatch_budget = dispatched + 200;
    while (dispatched < dispatch_budget) @(posedge clk);
    wait_idle(40000);
    check_drained();
    if (lag_stops != 0) fail($sformatf("%0d channels fell behind the lag guard", lag_stops));
    $display("reset: %0d blocks after the reset", wb_rec);
  endtask

  function automatic void check_latched(int band, string name, longint unsigned sample, int wanted);
    automatic int seen = latches_at_sample.exists(sample) ? latches_at_sample[sample] : 0;
    if (seen != wanted) fail($sformatf("band %0d: %s latched by %0d of %0d channels", band, name, seen, wanted));
  endfunction

  // A TIC restart while the channels lag: the last TIC of the old sequence
  // and TIC 0 of the new one, in block W + 1 or W + 2 of the restart, are
  // latched by every channel, each with its own number
  task automatic run_restart();
    block_t start = 90;
    automatic int chans_wanted = (NUM_BANDS > 1) ? 6 : 4;
    longint unsigned old_sample[NUM_BANDS];
    longint unsigned new_sample[NUM_BANDS];
    set_frame($urandom_range(1));
    ev_ready_pct = 80;
    wb_ready_pct = 80;
    update_delay = 1;
    for (int band = 0; band < NUM_BANDS; band++) begin
      sample_rate_hz[band] = 20.0e6;
      init_ring(band, start);
      old_sample[band] = longint'(start - 3) * BLOCK_SAMPLES + $urandom_range(255);
      new_sample[band] = longint'(start + 1 + band) * BLOCK_SAMPLES + $urandom_range(255);
      tic_plan[band].valid = 1;
      tic_plan[band].period = $urandom_range(4352, 6000);
      tic_plan[band].base = new_sample[band];
      tic_plan[band].earlier_valid = 1;
      tic_plan[band].earlier_sample = old_sample[band];
      tic_plan[band].earlier_number = $urandom_range(0, 7);
      writer_period[band] = 257 * chans_wanted * 3 / 2;
      writer_count[band] = 0;
    end
    for (int id = 0; id < chans_wanted; id++) begin
      automatic int band = id % NUM_BANDS;
      nco_words_t words;
      words.carr_word = random_carr_word();
      words.code_word = code_word_for(sample_rate_hz[band], 1.0);
      void'(add_channel(band, slot_idx_t'(id), ch_mode_e'(id % 3), 16'd8192, start - block_t'(12 + id % 3),
                        $urandom_range(510), $urandom(), $urandom(), words));
    end
    dispatch_budget = chans_wanted * 24;
    writer_on = 1;
    scheduler_on = 1;
    while (dispatched < dispatch_budget) @(posedge clk);
    wait_idle(40000);
    check_drained();
    if (abandons != 0) fail($sformatf("%0d blocks abandoned", abandons));
    if (lag_stops != 0) fail($sformatf("%0d channels fell behind the lag guard", lag_stops));
    for (int band = 0; band < NUM_BANDS; band++) begin
      automatic int per_band = 0;
      for (int id = 0; id < chans_wanted; id++) per_band += int'(id % NUM_BANDS == band);
      check_latched(band, "old TIC", old_sample[band], per_band);
      check_latched(band, "new TIC 0", new_sample[band], per_band);
    end
    $display("restart: %0d blocks, %0d events", wb_count, ev_count);
  endtask

  // Block period with everything ready, worst-case and spread frames
  task automatic run_throughput();
    real period[2];
    ev_ready_pct = 100;
    wb_ready_pct = 100;
    update_delay = 0;
    sample_rate_hz[0] = 40.0e6;
    for (int pass = 0; pass < 2; pass++) begin
      block_t start = 200 + 200 * pass;
      int first_wb;
      automatic int base_chan = num_chans;
      for (int band = 0; band < NUM_BANDS; band++) bank_slot[band][0] = 2;
      for (int band = 0; band < NUM_BANDS; band++) bank_slot[band][1] = (pass == 0) ? 2 : 6;
      init_ring(0, start);
      tic_plan[0].valid = 1;
      tic_plan[0].period = 4352;
      tic_plan[0].base = longint'(start) * BLOCK_SAMPLES + 77;
      for (int id = 0; id < 4; id++) begin
        nco_words_t words;
        words.carr_word = random_carr_word();
        words.code_word = code_word_for(sample_rate_hz[0], 1.0);
        void'(add_channel(0, slot_idx_t'(id), MODE_OPEN, 16'd16384, start - 2, $urandom_range(510), $urandom(),
                          $urandom(), words));
      end
      writer_follow = 1;
      writer_on = 1;
      scheduler_on = 1;
      first_wb = wb_cycles.size();
      dispatch_budget = dispatched + 120;
      while (dispatched < dispatch_budget) @(posedge clk);
      wait_idle(40000);
      for (int id = base_chan; id < num_chans; id++) chans[id].active = 0;
      period[pass] = real'(wb_cycles[wb_cycles.size()-1] - wb_cycles[first_wb+10]) / real'(wb_cycles.size() - first_wb - 11);
      writer_on = 0;
    end
    check_drained();
    $display("lane block period: %0.2f cycles with one bank slot a frame, %0.2f with two", period[0], period[1]);
    if (period[0] > 264.0 || period[1] > 264.0) fail("block overhead above 8 cycles");
  endtask

  initial begin
    disp_valid = 1'b0;
    disp = '0;
    update_delay = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      writer_block[band] = '0;
      tic_plan[band].valid = 0;
      for (int stage = 0; stage < RING_RD_LATENCY; stage++) ring_pipe[band][stage] = '0;
      bank_slot[band][0] = 0;
      bank_slot[band][1] = 4;
    end
    stream_seed = {$urandom(), $urandom()};
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("lane test %s", test_name);
    reset_lane();
    case (test_name)
      "random": run_random();
      "edges": run_edges();
      "abandon": run_abandon();
      "throughput": run_throughput();
      "reset": run_reset(3);
      "reset_one": run_reset(1);
      "restart": run_restart();
      default: fail({"unknown test ", test_name});
    endcase
    if (errors == 0) begin
      $display("PASS: lane %s", test_name);
      $finish;
    end else begin
      $display("FAIL: lane %s with %0d errors", test_name, errors);
      $fatal(1, "lane test failed");
    end
  end

endmodule
