// Calibration sequencer testbench: the sequencer against models of the
// scheduler, the loop processor, the NCO bank and the generators, with the
// start arithmetic, the sequence, the refusals, every abort and the batches
// checked against values worked out here from the bias calibration chapter
`timescale 1ns / 1ps
module tb_cal_seq;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int CAL_OUT_DONE = 1;
  localparam int CAL_OUT_HOST = 2;
  localparam int CAL_OUT_CHANNEL = 3;
  localparam int CAL_OUT_ADC_RESET = 4;
  localparam int CAL_OUT_INPUT_LOST = 5;
  localparam int CAL_OUT_TIMEOUT = 6;
  localparam int CAL_OUT_START = 7;
  localparam int CAL_OUT_MARKER = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;

  // Sequencer ports
  jsh_reg_if reg_bus (.clk(clk));
  slot_cfg_t [NUM_BANDS-1:0] slot_cfg;
  block_t writer_block[NUM_BANDS];
  sidx_t sample_index[NUM_BANDS];
  logic [NUM_BANDS-1:0] marker_valid;
  sidx_t marker_index[NUM_BANDS];
  logic [NUM_BANDS-1:0] input_lost;
  logic [NUM_BANDS-1:0] adc_in_reset;
  logic [NUM_BANDS-1:0][TIC_NUM_W-1:0] tic_count;
  logic [NUM_BANDS-1:0] tic_enabled;
  logic stop_valid;
  ch_t stop_ch;
  stop_reason_e stop_reason;
  logic cmd_valid;
  cal_cmd_t cmd;
  logic cmd_done;
  cmd_result_e cmd_result;
  logic query_valid;
  cal_query_t query;
  logic query_done;
  logic query_idle;
  logic query_admit;
  logic commit_valid;
  cal_commit_t commit;
  logic commit_done;
  cmd_result_e commit_result;
  logic result_valid;
  cal_result_t result;
  logic [NUM_BANDS-1:0] cal_active;
  sidx_t cal_start[NUM_BANDS];
  sidx_t cal_end[NUM_BANDS];
  logic [3:0] cal_epoch0[NUM_BANDS];
  logic [NUM_BANDS-1:0] cal_first_odd;
  cal_coef_t cal_c1[NUM_BANDS][NUM_SLOTS];
  cal_coef_t cal_c3[NUM_BANDS][NUM_SLOTS];
  logic [NUM_BANDS-1:0] gen_enable;
  logic [NUM_BANDS-1:0][NUM_SLOTS-1:0][FREQ_W-1:0] gen_words;
  logic [NUM_BANDS-1:0][FREQ_W-1:0] gen_chip_rate;
  logic [NUM_BANDS-1:0][NUM_SLOTS-1:0][3:0] gen_batch;
  logic [NUM_BANDS-1:0][7:0] gen_window;
  logic [NUM_BANDS-1:0][3:0] gen_batches;
  logic [NUM_BANDS-1:0] gen_running;
  logic [NUM_BANDS-1:0] gen_ready;

  // The model generator is ready whenever it is idle
  assign gen_ready = ~gen_running;
  logic irq_done;
  logic irq_abort;

  jsh_cal_seq dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_bus.req),
      .o_reg_rsp      (reg_bus.rsp),
      .i_slot_cfg     (slot_cfg),
      .i_writer_block (writer_block),
      .i_sample_index (sample_index),
      .i_marker_valid (marker_valid),
      .i_marker_index (marker_index),
      .i_input_lost   (input_lost),
      .i_adc_in_reset (adc_in_reset),
      .i_tic_count    (tic_count),
      .i_tic_enabled  (tic_enabled),
      .i_stop_valid   (stop_valid),
      .i_stop_ch      (stop_ch),
      .i_stop_reason  (stop_reason),
      .o_cmd_valid    (cmd_valid),
      .o_cmd          (cmd),
      .i_cmd_done     (cmd_done),
      .i_cmd_result   (cmd_result),
      .o_query_valid  (query_valid),
      .o_query        (query),
      .i_query_done   (query_done),
      .i_query_idle   (query_idle),
      .i_query_admit  (query_admit),
      .o_commit_valid (commit_valid),
      .o_commit       (commit),
      .i_commit_done  (commit_done),
      .i_commit_result(commit_result),
      .i_result_valid (result_valid),
      .i_result       (result),
      .o_cal_active   (cal_active),
      .o_cal_start    (cal_start),
      .o_cal_end      (cal_end),
      .o_cal_epoch0   (cal_epoch0),
      .o_cal_first_odd(cal_first_odd),
      .o_cal_c1       (cal_c1),
      .o_cal_c3       (cal_c3),
      .o_gen_enable   (gen_enable),
      .o_gen_words    (gen_words),
      .o_gen_chip_rate(gen_chip_rate),
      .o_gen_batch    (gen_batch),
      .o_gen_window   (gen_window),
      .o_gen_batches  (gen_batches),
      .i_gen_running  (gen_running),
      .i_gen_ready    (gen_ready),
      .o_irq_done     (irq_done),
      .o_irq_abort    (irq_abort)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL: t=%0d %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("cycle watchdog");
      $finish;
    end
  end

  // Expected values from the chapter
  function automatic logic [31:0] newman(input int slot);
    longint unsigned numerator;
    numerator = longint'((slot * slot) % 28) * (64'd1 << 32) + 64'd14;
    return 32'(numerator / 64'd28);
  endfunction

  function automatic logic [31:0] carrier_word(input slot_cfg_t table_cfg, input int slot);
    return table_cfg.base + 32'((32'(signed'(table_cfg.first_slot)) + slot) * table_cfg.spacing);
  endfunction

  // Code phase offset of slot index i, 2^-32 chip
  function automatic longint unsigned code_offset(input int slot);
    return ((longint'(slot) << 32) + 64'd7) / 64'd14;
  endfunction

  // Carrier offset steps of the chapter, by position in the batch
  localparam int STEPS20[14] = '{11, 15, 6, 9, 17, 2, 9, 3, 15, 13, 2, 18, 4, 17};
  localparam int STEPS10[10] = '{6, 4, 0, 7, 8, 8, 7, 0, 4, 6};

  // D(i) = q(m) x G with G = floor((2 R + 511 N) / (1022 N))
  function automatic logic [31:0] carrier_offset(input slot_cfg_t table_cfg, input int count,
                                                 input int window, input int slot);
    longint unsigned grid;
    longint unsigned unit;
    int step;
    grid = (window % 20 == 0) ? 20 : 10;
    unit = (2 * longint'(table_cfg.chip_rate) + 511 * grid) / (1022 * grid);
    step = (grid == 20) ? STEPS20[slot % count] : STEPS10[slot % count];
    return 32'(longint'(step) * unit);
  endfunction

  typedef struct {
    block_t block;
    logic [CHIP_IDX_W-1:0] slot_chip[NUM_SLOTS];
    logic [31:0] slot_frac[NUM_SLOTS];
    logic [31:0] carr_frac[NUM_SLOTS];
  } start_state_t;

  // Block and phases of batch j: KOPEN, B = ((S0 + L + KOPEN) >> 8) - 1, K = 256 B - S0 - L
  function automatic start_state_t start_state(input slot_cfg_t table_cfg, input sidx_t s0,
                                               input int latency, input int count,
                                               input int window, input int batch);
    start_state_t state;
    longint unsigned total;
    longint unsigned open;
    longint k;
    longint position;
    longint chips;
    total = (longint'(batch * window) * 511) << 32;
    open = (total + longint'(table_cfg.chip_rate) - 1) / longint'(table_cfg.chip_rate);
    state.block = block_t'(((longint'(s0) + latency + open) >> 8) - 1);
    k = (longint'(state.block) << 8) - longint'(s0) - latency;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      position = k * longint'(table_cfg.chip_rate) + longint'(code_offset(slot));
      chips = position >>> 32;
      state.slot_chip[slot] = CHIP_IDX_W'(((chips % 511) + 511) % 511);
      state.slot_frac[slot] = position[31:0];
      state.carr_frac[slot] = newman(slot) + 32'(k * longint'(carrier_word(table_cfg, slot) +
          carrier_offset(table_cfg, count, window, slot)));
    end
    return state;
  endfunction

  // Register access, one thread at a time
  jsh_reg_driver bus = new(reg_bus);

  function automatic logic [REG_ADDR_W-1:0] band_reg(input int band,
                                                     input logic [REG_ADDR_W-1:0] reg_offset);
    return WIN_CAL + REG_ADDR_W'(band) * CAL_BAND_STRIDE + reg_offset;
  endfunction

  // Curve words at 0x100 + 0x80 band + 4 slot (c1) and 0x40 above (c3)
  function automatic logic [REG_ADDR_W-1:0] curve_reg(input int band, input logic c3,
                                                      input int slot);
    return WIN_CAL + REG_ADDR_W'(16'h0100 + 16'h0080 * band + (c3 ? 16'h0040 : 16'h0000) +
                                 4 * slot);
  endfunction

  // Distinct test values per band, slot and coefficient
  function automatic logic [31:0] curve_value(input int band, input logic c3, input int slot);
    return c3 ? 32'h1357_0000 + 32'(band * 977 + slot * 31) : 32'hFFFE_0000 - 32'(band * 4099 + slot * 257);
  endfunction

  task automatic write_reg(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input cmd_result_e expect_code);
    reg_rsp_t rsp;
    bus.write(addr, data, rsp);
    if (expect_code == CMD_OK && (rsp.refused || rsp.error)) begin
      fail($sformatf("write of %h refused with %0d", addr, rsp.rdata[3:0]));
    end
    if (expect_code != CMD_OK && !(rsp.refused && rsp.rdata[3:0] == expect_code)) begin
      fail($sformatf(
           "write of %h: refused %0b code %0d, expected code %0d",
           addr,
           rsp.refused,
           rsp.rdata[3:0],
           expect_code
           ));
    end
  endtask

  task automatic read_reg(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    reg_rsp_t rsp;
    bus.access(1'b0, addr, '0, rsp);
    if (rsp.error) fail($sformatf("read of %h answered with an error", addr));
    data = rsp.rdata;
  endtask

  task automatic expect_error(input logic [REG_ADDR_W-1:0] addr);
    reg_rsp_t rsp;
    bus.access(1'b0, addr, '0, rsp);
    if (!rsp.error || rsp.rdata != '0)
      fail($sformatf("read of %h not answered with an error", addr));
  endtask

  task automatic start_run(input int band, input cmd_result_e expect_code);
    write_reg(WIN_CAL + REG_CAL_CMD, 32'(1 | (band << 4)), expect_code);
  endtask

  task automatic abort_run(input int band);
    write_reg(WIN_CAL + REG_CAL_CMD, 32'(2 | (band << 4)), CMD_OK);
  endtask

  // Scheduler model
  ch_state_e ch_state[MAX_CHANNELS];
  ch_cfg_t ch_cfg[MAX_CHANNELS];
  block_t ch_block[MAX_CHANNELS];
  cal_cmd_t ch_start_cmd[MAX_CHANNELS];
  int ch_generation[MAX_CHANNELS];
  int refuse_start_ch = -1;
  logic admit_answer = 1'b1;
  int starts_seen[NUM_BANDS];
  int stops_seen[NUM_BANDS];
  stop_reason_e last_stop_reason[MAX_CHANNELS];
  int release_delay = 30;

  initial begin
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      ch_state[channel] = CH_IDLE;
      last_stop_reason[channel] = STOP_NONE;
      ch_generation[channel] = 0;
    end
  end

  task automatic emit_stop(input int channel, input stop_reason_e reason);
    @(negedge clk);
    stop_valid = 1'b1;
    stop_ch = ch_t'(channel);
    stop_reason = reason;
    @(negedge clk);
    stop_valid = 1'b0;
  endtask

  task automatic release_later(input int channel);
    fork
      begin
        repeat (release_delay) @(posedge clk);
        ch_state[channel] = CH_IDLE;
      end
    join_none
  endtask

  initial begin
    cmd_done = 1'b0;
    cmd_result = CMD_OK;
    stop_valid = 1'b0;
    stop_ch = '0;
    stop_reason = STOP_NONE;
    forever begin
      @(posedge clk);
      if (rst_n && cmd_valid) begin
        cal_cmd_t taken;
        cmd_result_e code;
        int channel;
        logic reset_seen;
        taken = cmd;
        channel = int'(taken.ch);
        reset_seen = 1'b0;
        repeat ($urandom_range(
            3, 12
        )) begin
          @(posedge clk);
          reset_seen |= !rst_n;
          if (!reset_seen && (cmd != taken || !cmd_valid))
            fail("scheduler command changed before its answer");
        end
        // The scheduler is reset with the sequencer and forgets the command
        if (reset_seen) continue;
        code = CMD_OK;
        if (taken.op == OP_START) begin
          if (channel == refuse_start_ch) code = CMD_CONFIG_REJECTED;
          else if (ch_state[channel] != CH_IDLE) code = CMD_BUSY;
          else begin
            ch_state[channel] = CH_ACTIVE;
            ch_cfg[channel] = taken.cfg;
            ch_block[channel] = taken.block;
            ch_start_cmd[channel] = taken;
            ch_generation[channel]++;
            starts_seen[taken.cfg.band]++;
          end
        end else if (taken.op == OP_STOP) begin
          if (ch_state[channel] != CH_ACTIVE) code = CMD_NOT_ACTIVE;
          else begin
            ch_state[channel] = CH_DRAINING;
            last_stop_reason[channel] = taken.reason;
            stops_seen[ch_cfg[channel].band]++;
            fork
              begin
                automatic int stopped = channel;
                automatic stop_reason_e why = taken.reason;
                emit_stop(stopped, why);
                release_later(stopped);
              end
            join_none
          end
        end else begin
          code = CMD_BAD_ARG;
        end
        @(negedge clk);
        cmd_done   = 1'b1;
        cmd_result = code;
        @(negedge clk);
        cmd_done = 1'b0;
      end
    end
  end

  // Query model: five cycles, idle from the channel states
  initial begin
    query_done  = 1'b0;
    query_idle  = 1'b0;
    query_admit = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && query_valid) begin
        repeat (4) @(posedge clk);
        if (!rst_n || !query_valid) continue;
        @(negedge clk);
        query_idle = 1'b1;
        for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
          if (query.mask[channel] && (channel >= NUM_CHANNELS || ch_state[channel] != CH_IDLE)) begin
            query_idle = 1'b0;
          end
        end
        query_admit = admit_answer;
        query_done  = 1'b1;
        @(negedge clk);
        query_done = 1'b0;
      end
    end
  end

  // NCO commit model
  int commit_busy_left = 0;
  cal_commit_t last_commit[NUM_BANDS];
  int commits_seen[NUM_BANDS];

  initial begin
    commit_done   = 1'b0;
    commit_result = CMD_OK;
    forever begin
      @(posedge clk);
      if (rst_n && commit_valid && !commit_done) begin
        @(negedge clk);
        commit_done = 1'b1;
        if (commit_busy_left > 0) begin
          commit_busy_left--;
          commit_result = CMD_BUSY;
        end else if (!tic_enabled[commit.band] || commit.tic < tic_count[commit.band]) begin
          commit_result = CMD_COMMIT_LATE;
        end else begin
          commit_result = CMD_OK;
          last_commit[commit.band] = commit;
          commits_seen[commit.band]++;
        end
        @(negedge clk);
        commit_done = 1'b0;
      end
    end
  end

  // Loop model: a result for every calibration start, some time later
  logic signed [BIAS_W-1:0] tau_given[NUM_BANDS][NUM_SLOTS];
  logic signed [BIAS_W-1:0] theta_given[NUM_BANDS][NUM_SLOTS];
  int results_auto = 1;
  int result_delay = 200;

  initial begin
    result_valid = 1'b0;
    result = '0;
    forever begin
      @(posedge clk);
      if (rst_n && cmd_done && cmd_result == CMD_OK && cmd.op == OP_START && results_auto != 0) begin
        fork
          begin
            automatic cal_cmd_t started = cmd;
            automatic int generation = ch_generation[cmd.ch];
            repeat (result_delay + $urandom_range(50)) @(posedge clk);
            if (ch_state[started.ch] == CH_ACTIVE && ch_generation[started.ch] == generation) begin
              automatic cal_result_t answer;
              answer.ch = started.ch;
              answer.slot = started.cfg.slot;
              answer.band = started.cfg.band;
              answer.code_bias = $urandom;
              if ($urandom_range(9) == 0) answer.code_bias = -16'sd32768;
              answer.carr_bias = $urandom;
              tau_given[started.cfg.band][started.cfg.slot] = answer.code_bias;
              theta_given[started.cfg.band][started.cfg.slot] = answer.carr_bias;
              @(negedge clk);
              while (result_valid) @(negedge clk);
              result_valid = 1'b1;
              result = answer;
              @(negedge clk);
              result_valid = 1'b0;
            end
          end
        join_none
      end
    end
  end

  // Generator model: running follows the enable after a few cycles, and the
  // markers come through the input path later still
  int marker_delay = 40;
  logic s0_forced[NUM_BANDS] = '{default: 1'b0};
  sidx_t s0_force_index[NUM_BANDS];
  sidx_t s0_given[NUM_BANDS];
  sidx_t s1_given[NUM_BANDS];
  logic drop_s1[NUM_BANDS];
  logic index_held[NUM_BANDS] = '{default: 1'b0};

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_gen_model
    initial begin
      gen_running[band]  = 1'b0;
      marker_valid[band] = 1'b0;
      marker_index[band] = '0;
      forever begin
        @(posedge clk);
        if (gen_enable[band] && !gen_running[band]) begin
          repeat (10) @(posedge clk);
          gen_running[band] = 1'b1;
          fork
            begin
              repeat (marker_delay) @(posedge clk);
              s0_given[band] = s0_forced[band] ? s0_force_index[band] : sample_index[band];
              @(negedge clk);
              marker_valid[band] = 1'b1;
              marker_index[band] = s0_given[band];
              @(negedge clk);
              marker_valid[band] = 1'b0;
            end
          join_none
        end
        if (!gen_enable[band] && gen_running[band]) begin
          repeat (10) @(posedge clk);
          gen_running[band] = 1'b0;
          if (!drop_s1[band]) begin
            repeat (20) @(posedge clk);
            s1_given[band] = sample_index[band];
            @(negedge clk);
            marker_valid[band] = 1'b1;
            marker_index[band] = s1_given[band];
            @(negedge clk);
            marker_valid[band] = 1'b0;
          end
        end
      end
    end

    // The sample index runs at one sample in eight cycles, unless held as
    // behind a held input FIFO
    initial begin
      sample_index[band] = 48'd1_000_000 + 48'(band * 777) + 48'($urandom_range(255));
      forever begin
        repeat (8) @(posedge clk);
        if (!index_held[band]) sample_index[band]++;
        writer_block[band] = block_of(sample_index[band] - 48'd3);
      end
    end
  end

  // Interrupt counts
  int irq_done_count = 0;
  int irq_abort_count = 0;
  int band_done_count[NUM_BANDS];

  initial begin
    for (int band = 0; band < NUM_BANDS; band++) band_done_count[band] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && irq_done) irq_done_count++;
    if (rst_n && irq_abort) irq_abort_count++;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (rst_n && dut.run_irq_done[band]) band_done_count[band]++;
    end
  end

  // Spacing of runs: no generator enable before the band's sample index has
  // passed the end of the last interval by SPACING_SAMPLES
  localparam int SPACING_SAMPLES = 8192;
  logic spacing_set[NUM_BANDS];
  sidx_t spacing_mark[NUM_BANDS];
  sidx_t enable_index[NUM_BANDS];

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_spacing
    initial begin
      logic active_before;
      logic enable_before;
      active_before = 1'b0;
      enable_before = 1'b0;
      spacing_set[band] = 1'b0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          spacing_set[band] = 1'b0;
        end else begin
          if (active_before && !cal_active[band]) begin
            spacing_set[band]  = 1'b1;
            spacing_mark[band] = cal_end[band] + 48'(SPACING_SAMPLES);
          end
          if (gen_enable[band] && !enable_before) begin
            enable_index[band] = sample_index[band];
            if (spacing_set[band] && sample_index[band] < spacing_mark[band]) begin
              fail($sformatf("band %0d generator enabled at sample %0d, before %0d", band,
                             sample_index[band], spacing_mark[band]));
            end
          end
        end
        active_before = cal_active[band];
        enable_before = gen_enable[band];
      end
    end
  end

  // Slot tables and settings of a run: a window of 20 or 40 epochs for more than
  // ten slots a batch, otherwise of 10 to 30
  int latency[NUM_BANDS];
  int count_of[NUM_BANDS];
  int window_of[NUM_BANDS];

  task automatic set_band(input int band, input int base, input int count, input int lat);
    logic [31:0] value;
    slot_cfg[band].base = $urandom;
    slot_cfg[band].spacing = $urandom;
    slot_cfg[band].first_slot = SLOT_NUM_W'($urandom_range(31));
    slot_cfg[band].chip_rate = 32'($urandom_range(32'h0400_0000, 32'h2000_0000));
    latency[band] = lat;
    count_of[band] = count;
    window_of[band] = (count > 10) ? 20 * $urandom_range(1, 2) : 10 * $urandom_range(1, 3);
    write_reg(band_reg(band, REG_CAL_CHANNELS), 32'(base | (count << 8) | (1638 << 16) | (1 << 12)),
              CMD_OK);
    read_reg(band_reg(band, REG_CAL_CHANNELS), value);
    if (value[12]) fail($sformatf("band %0d CAL_CHANNELS bit 12 is no longer a field", band));
    write_reg(band_reg(band, REG_CAL_WINDOW), 32'(window_of[band]), CMD_OK);
    write_reg(band_reg(band, REG_CAL_LATENCY), 32'(lat), CMD_OK);
  endtask

  task automatic wait_phase(input int band, input int phase, input int limit);
    logic [31:0] status;
    for (int attempt = 0; attempt < limit; attempt++) begin
      read_reg(band_reg(band, REG_CAL_STATUS), status);
      if (int'(status[2:0]) == phase) return;
      repeat (20) @(posedge clk);
    end
    fail($sformatf("band %0d never reached phase %0d", band, phase));
  endtask

  task automatic expect_outcome(input int band, input int outcome);
    logic [31:0] status;
    read_reg(band_reg(band, REG_CAL_STATUS), status);
    if (int'(status[7:4]) != outcome) begin
      fail($sformatf("band %0d outcome %0d, expected %0d", band, status[7:4], outcome));
    end
    if (status[2:0] != 3'd0) fail($sformatf("band %0d not idle after its run", band));
    if (gen_enable[band]) fail($sformatf("band %0d generator enabled after its run", band));
  endtask

  // The generator configuration of the run
  task automatic check_config(input int band);
    int count;
    count = count_of[band];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      automatic logic [31:0] want = carrier_word(slot_cfg[band], slot) +
          carrier_offset(slot_cfg[band], count, window_of[band], slot);
      if (gen_words[band][slot] != want)
        fail($sformatf("band %0d slot %0d carrier word %h, expected %h", band, slot,
                       gen_words[band][slot], want));
      if (int'(gen_batch[band][slot]) != slot / count)
        fail($sformatf("band %0d slot %0d batch %0d", band, slot, gen_batch[band][slot]));
    end
    if (int'(gen_window[band]) != window_of[band] ||
        int'(gen_batches[band]) != (NUM_SLOTS + count - 1) / count ||
        gen_chip_rate[band] != slot_cfg[band].chip_rate)
      fail($sformatf("band %0d generator window, batches or chip rate", band));
    if (int'(cal_epoch0[band]) != window_of[band] / 10 - 1)
      fail($sformatf("band %0d window code %0d", band, cal_epoch0[band]));
  endtask

  // Check every start of a batch against the chapter's arithmetic
  task automatic check_starts(input int band, input int base, input int first_slot, input int size,
                              input int batch);
    start_state_t state;
    logic [31:0] block_lo;
    state = start_state(slot_cfg[band], s0_given[band], latency[band], count_of[band],
                        window_of[band], batch);
    for (int member = 0; member < size; member++) begin
      automatic int channel = base + member;
      automatic cal_cmd_t taken = ch_start_cmd[channel];
      automatic int slot = first_slot + member;
      if (int'(taken.cfg.slot) != slot)
        fail($sformatf("channel %0d slot %0d, expected %0d", channel, taken.cfg.slot, slot));
      if (taken.cfg.mode != MODE_CAL || taken.cfg.band != BAND_W'(band) || taken.cfg.profile != 0 ||
          taken.cfg.half_spacing != 16'd1638) begin
        fail($sformatf("channel %0d configuration", channel));
      end
      if (taken.block != state.block)
        fail($sformatf("channel %0d start block %0d, expected %0d", channel, taken.block,
                       state.block));
      if (taken.chip != state.slot_chip[slot] || taken.code_frac != state.slot_frac[slot]) begin
        fail($sformatf(
             "channel %0d code %0d/%h, expected %0d/%h",
             channel,
             taken.chip,
             taken.code_frac,
             state.slot_chip[slot],
             state.slot_frac[slot]
             ));
      end
      if (taken.carr_frac != state.carr_frac[slot]) begin
        fail($sformatf(
             "channel %0d carrier %h, expected %h", channel, taken.carr_frac, state.carr_frac[slot]
             ));
      end
      if (taken.doppler != carrier_offset(slot_cfg[band], count_of[band], window_of[band], slot))
        fail($sformatf("channel %0d Doppler %h", channel, taken.doppler));
    end
    read_reg(band_reg(band, REG_CAL_BATCH_BLOCK_LO), block_lo);
    if (block_lo != state.block[31:0]) fail("CAL_BATCH_BLOCK differs from the start block");
  endtask

  // The commit holds every slot's negated offset and its phase
  task automatic check_commit(input int band, input logic [31:0] tic_before);
    cal_commit_t seen;
    logic [31:0] commit_tic;
    seen = last_commit[band];
    if (seen.tic != tic_before + 1)
      fail($sformatf("commit TIC %0d, expected %0d", seen.tic, tic_before + 1));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      automatic
      logic signed [BIAS_W-1:0]
      want = (tau_given[band][slot] == -16'sd32768) ? 16'sd32767 : -tau_given[band][slot];
      if ($signed(seen.code_bias[slot]) != want)
        fail($sformatf(
             "slot %0d code bias %0d, expected %0d", slot, $signed(seen.code_bias[slot]), want));
      if ($signed(seen.carr_bias[slot]) != theta_given[band][slot])
        fail($sformatf("slot %0d carrier bias", slot));
    end
    read_reg(band_reg(band, REG_CAL_COMMIT_TIC), commit_tic);
    if (commit_tic != seen.tic) fail("CAL_COMMIT_TIC differs from the commit");
  endtask

  task automatic check_interval(input int band, input logic s1_expected);
    logic [31:0] low;
    if (cal_start[band] != s0_given[band])
      fail($sformatf("band %0d interval start %0d, S0 %0d", band, cal_start[band], s0_given[band]));
    if (s1_expected && cal_end[band] != s1_given[band] + 48'(latency[band]) + 1) begin
      fail($sformatf(
           "band %0d interval end %0d, expected S1 + L + 1 = %0d",
           band,
           cal_end[band],
           s1_given[band] + 48'(latency[band]) + 1
           ));
    end
    if (cal_active[band]) fail("interval still active after the run");
    read_reg(band_reg(band, REG_CAL_S0_LO), low);
    if (low != s0_given[band][31:0]) fail("CAL_S0_LO");
    if (s1_expected) begin
      read_reg(band_reg(band, REG_CAL_S1_LO), low);
      if (low != s1_given[band][31:0]) fail("CAL_S1_LO");
    end
    read_reg(band_reg(band, REG_CAL_END_LO), low);
    if (low != cal_end[band][31:0]) fail("CAL_END_LO");
  endtask

  // Stops of the last run of a band carry this reason
  task automatic check_stop_reasons(input int base, input int count, input stop_reason_e reason);
    for (int channel = base; channel < base + count; channel++) begin
      if (ch_state[channel] == CH_ACTIVE) fail($sformatf("channel %0d left active", channel));
      if (last_stop_reason[channel] != reason) begin
        fail($sformatf(
             "channel %0d stop reason %0d, expected %0d", channel, last_stop_reason[channel], reason
             ));
      end
    end
  endtask

  // A whole run of one band
  task automatic full_run(input int band, input int base, input int count);
    set_band(band, base, count, $urandom_range(255));
    checked_run(band, base, count);
  endtask

  // A run started as soon as the last one has ended, enabled once the index
  // reaches the spacing mark
  task automatic spaced_run(input int band, input int base, input int count);
    sidx_t mark;
    mark = cal_end[band] + 48'(SPACING_SAMPLES);
    if (sample_index[band] + 48'(SPACING_SAMPLES / 2) > mark)
      fail("spaced run begins too late to see the spacing");
    checked_run(band, base, count);
    if (enable_index[band] < mark || enable_index[band] > mark + 48'd4)
      fail($sformatf("band %0d enabled at sample %0d, spacing mark %0d", band, enable_index[band],
                     mark));
  endtask

  // A run with the band already set, every start and the end checked
  task automatic checked_run(input int band, input int base, input int count);
    logic [31:0] tic_before;
    int first_slot;
    int batch;
    int done_before;
    done_before = band_done_count[band];
    starts_seen[band] = 0;
    start_run(band, CMD_OK);
    wait_phase(band, 2, 6000);
    first_slot = 0;
    batch = 0;
    check_config(band);
    while (first_slot < NUM_SLOTS) begin
      automatic int size = (NUM_SLOTS - first_slot < count) ? NUM_SLOTS - first_slot : count;
      while (starts_seen[band] < first_slot + size) @(posedge clk);
      tic_before = tic_count[band];
      check_starts(band, base, first_slot, size, batch);
      first_slot += size;
      batch++;
    end
    while (band_done_count[band] == done_before) @(posedge clk);
    check_commit(band, tic_count[band]);
    check_stop_reasons(base, count, STOP_CAL_DONE);
    expect_outcome(band, CAL_OUT_DONE);
    check_interval(band, 1'b1);
  endtask

  // An abort, with the channels stopped for it and no commit
  task automatic expect_abort(input int band, input int base, input int count, input int outcome,
                              input int commits_before);
    int wait_cycles;
    wait_cycles = 0;
    while (dut.run_busy[band] && wait_cycles < 200000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (dut.run_busy[band]) fail("run never ended after an abort");
    expect_outcome(band, outcome);
    if (commits_seen[band] != commits_before) fail("an aborted run committed");
    for (int channel = base; channel < base + count; channel++) begin
      if (ch_state[channel] == CH_ACTIVE)
        fail($sformatf("channel %0d left active by the abort", channel));
    end
  endtask

  task automatic wait_idle_channels();
    repeat (release_delay + 40) @(posedge clk);
  endtask

  // A run whose S1 was dropped: not seen, and the end taken from the sample index
  task automatic check_without_s1(input int band);
    logic [31:0] value;
    read_reg(band_reg(band, REG_CAL_STATUS), value);
    if (value[3]) fail("S1 seen although it was dropped");
    if (cal_end[band] <= s0_given[band] ||
        cal_end[band] > sample_index[band] + 48'(latency[band]) + 48'd1) begin
      fail("interval end without S1 not taken from the sample index");
    end
    drop_s1[band] = 1'b0;
    wait_idle_channels();
  endtask

  // Every register of a band and the ports they drive at their reset values
  task automatic check_band_reset_values(input int band);
    logic [REG_ADDR_W-1:0] offsets[13] = '{
        REG_CAL_CHANNELS, REG_CAL_LATENCY, REG_CAL_TIMEOUT, REG_CAL_STATUS, REG_CAL_S0_LO,
        REG_CAL_S0_HI, REG_CAL_S1_LO, REG_CAL_S1_HI, REG_CAL_COMMIT_TIC, REG_CAL_BATCH_BLOCK_LO,
        REG_CAL_BATCH_BLOCK_HI, REG_CAL_END_LO, REG_CAL_END_HI
    };
    logic [31:0] reset_values[13] = '{
        32'h0666_0E00, 0, 32'd8325000, 0, 0, 0, 0, 0, 0, 0, 0, 32'hFFFF_FFFF, 32'h0000_FFFF
    };
    logic [31:0] value;
    foreach (offsets[k]) begin
      read_reg(band_reg(band, offsets[k]), value);
      if (value != reset_values[k])
        fail($sformatf("band %0d register %h reads %h after the reset, reset value %h", band,
                       offsets[k], value, reset_values[k]));
    end
    read_reg(band_reg(band, REG_CAL_WINDOW), value);
    if (value != 32'd20) fail($sformatf("band %0d CAL_WINDOW reads %0d after the reset", band, value));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      read_reg(curve_reg(band, 1'b0, slot), value);
      if ($signed(value) != -62259 || cal_c1[band][slot] != -62259)
        fail($sformatf("band %0d CAL_CURVE_C1[%0d] %h, port %h after the reset", band, slot, value,
                       cal_c1[band][slot]));
      read_reg(curve_reg(band, 1'b1, slot), value);
      if (value != '0 || cal_c3[band][slot] != '0)
        fail($sformatf("band %0d CAL_CURVE_C3[%0d] %h, port %h after the reset", band, slot, value,
                       cal_c3[band][slot]));
    end
    if (gen_enable[band] || cal_active[band])
      fail($sformatf("band %0d generator enable or calibration interval after the reset", band));
  endtask

  // Core resets low at exactly one clock edge in a run of band 0, with the settings, the timeout
  // and the curves off their reset values: while a batch runs, while the run stops and while it
  // waits for S0. The scheduler model is reset with the sequencer. At the first edge out of
  // reset a read of CAL_STATUS waits on the bus, and every register then reads its reset value.
  // A checked run follows each reset.
  task automatic case_reset_one();
    reg_rsp_t rsp;
    int phases[3] = '{2, 5, 1};
    foreach (phases[round]) begin
      set_band(0, base_of[0], 7, $urandom_range(255));
      write_reg(band_reg(0, REG_CAL_TIMEOUT), 32'd9000000, CMD_OK);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        write_reg(curve_reg(0, 1'b0, slot), curve_value(0, 1'b0, slot), CMD_OK);
        write_reg(curve_reg(0, 1'b1, slot), curve_value(0, 1'b1, slot), CMD_OK);
      end
      start_run(0, CMD_OK);
      wait_phase(0, phases[round], 6000);
      if (phases[round] == 2) repeat (100) @(posedge clk);
      bus.lock.get(1);
      @(negedge clk);
      rst_n = 1'b0;
      for (int channel = 0; channel < MAX_CHANNELS; channel++) ch_state[channel] = CH_IDLE;
      @(negedge clk);
      rst_n = 1'b1;
      bus.offer_now(1'b0, band_reg(0, REG_CAL_STATUS), '0, 20, rsp);
      if (!rsp.valid || rsp.error || rsp.rdata != '0)
        fail($sformatf("CAL_STATUS read in the first cycle after the reset: valid %0b error %0b data %h",
                       rsp.valid, rsp.error, rsp.rdata));
      bus.lock.put(1);
      for (int band = 0; band < NUM_BANDS; band++) check_band_reset_values(band);
      wait_idle_channels();
      full_run(0, base_of[0], 7);
      if (NUM_BANDS > 1) full_run(1, base_of[1], 7);
    end
  endtask

  int base_of[NUM_BANDS];
  int bad_windows[6] = '{0, 15, 30, 170, 250, 10};
  sidx_t late_index;

  initial begin
    logic [31:0] value;
    int abort_before;
    int commits_before;
    reg_bus.req = '0;
    input_lost = '0;
    adc_in_reset = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      tic_count[band] = 32'd40;
      tic_enabled[band] = 1'b1;
      drop_s1[band] = 1'b0;
      starts_seen[band] = 0;
      stops_seen[band] = 0;
      commits_seen[band] = 0;
      base_of[band] = (NUM_BANDS > 1) ? 14 + band * 16 : 0;
    end
    slot_cfg = '0;
    repeat (5) @(posedge clk);

    // A request waiting as the reset ends is answered only once the port opens
    @(negedge clk);
    reg_bus.req.valid = 1'b1;
    reg_bus.req.write = 1'b0;
    reg_bus.req.addr = band_reg(0, REG_CAL_TIMEOUT);
    rst_n = 1'b1;
    @(posedge clk);
    if (reg_bus.rsp.valid) fail("register answer in the first cycle after reset");
    do @(posedge clk); while (!reg_bus.rsp.valid);
    if (reg_bus.rsp.rdata != 32'd8325000) fail("CAL_TIMEOUT reset value");
    @(negedge clk);
    reg_bus.req = '0;

    if ($test$plusargs("RESET_ONE")) begin
      case_reset_one();
      repeat (50) @(posedge clk);
      if (errors == 0) $display("PASS: calibration sequencer, one-cycle resets in runs");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end

    // Reset values and holes
    read_reg(band_reg(0, REG_CAL_CHANNELS), value);
    if (value != 32'h0666_0E00) fail($sformatf("CAL_CHANNELS reset value %h", value));
    read_reg(band_reg(0, REG_CAL_WINDOW), value);
    if (value != 32'd20) fail($sformatf("CAL_WINDOW reset value %h", value));
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        read_reg(curve_reg(band, 1'b0, slot), value);
        if ($signed(value) != -62259) fail($sformatf("CAL_CURVE_C1[%0d] reset value", slot));
        read_reg(curve_reg(band, 1'b1, slot), value);
        if (value != '0) fail($sformatf("CAL_CURVE_C3[%0d] reset value", slot));
      end
    end
    read_reg(band_reg(0, REG_CAL_STATUS), value);
    if (value != '0) fail("CAL_STATUS reset value");
    read_reg(WIN_CAL + REG_CAL_CMD, value);
    if (value != '0) fail("CAL_CMD read");
    expect_error(WIN_CAL + 16'h0004);
    expect_error(band_reg(NUM_BANDS, REG_CAL_CHANNELS));
    expect_error(band_reg(0, REG_CAL_CHANNELS) + 16'h0002);
    expect_error(band_reg(0, 16'h0044));
    expect_error(band_reg(0, 16'h0048));
    expect_error(curve_reg(0, 1'b0, 14));
    expect_error(curve_reg(0, 1'b1, 15));
    expect_error(curve_reg(NUM_BANDS, 1'b0, 0));
    expect_error(curve_reg(0, 1'b1, 3) + 16'h0001);

    // Every curve word is its own register and drives its own port
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        write_reg(curve_reg(band, 1'b0, slot), curve_value(band, 1'b0, slot), CMD_OK);
        write_reg(curve_reg(band, 1'b1, slot), curve_value(band, 1'b1, slot), CMD_OK);
      end
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        read_reg(curve_reg(band, 1'b0, slot), value);
        if (value != curve_value(band, 1'b0, slot) || cal_c1[band][slot] != $signed(value))
          fail($sformatf("CAL_CURVE_C1[%0d] of band %0d reads %h, port %h", slot, band, value,
                         cal_c1[band][slot]));
        read_reg(curve_reg(band, 1'b1, slot), value);
        if (value != curve_value(band, 1'b1, slot) || cal_c3[band][slot] != $signed(value))
          fail($sformatf("CAL_CURVE_C3[%0d] of band %0d reads %h, port %h", slot, band, value,
                         cal_c3[band][slot]));
      end
    end
    read_reg(band_reg(0, REG_CAL_CHANNELS), value);
    if (value != 32'h0666_0E00) fail("CAL_CHANNELS changed by the curve writes");
    if (NUM_BANDS > 1) begin
      read_reg(band_reg(1, REG_CAL_CHANNELS), value);
      if (value != 32'h0666_0E00) fail("CAL_CHANNELS of band 1 changed by the curve writes");
    end

    // Refusals, each leaving the generator off
    set_band(0, base_of[0], 0, 5);
    start_run(0, CMD_BAD_ARG);
    set_band(0, base_of[0], 15, 5);
    start_run(0, CMD_BAD_ARG);
    set_band(0, NUM_CHANNELS - 13, 14, 5);
    start_run(0, CMD_BAD_ARG);
    write_reg(WIN_CAL + REG_CAL_CMD, 32'h3, CMD_BAD_ARG);
    // Windows off the steps of 10, and more than ten slots on the 10-epoch grid
    set_band(0, base_of[0], 14, 5);
    foreach (bad_windows[index]) begin
      write_reg(band_reg(0, REG_CAL_WINDOW), 32'(bad_windows[index]), CMD_OK);
      start_run(0, CMD_BAD_ARG);
    end

    if (NUM_BANDS == 1) write_reg(WIN_CAL + REG_CAL_CMD, 32'h11, CMD_BAD_ARG);
    set_band(0, base_of[0], 14, 5);
    admit_answer = 1'b0;
    start_run(0, CMD_CONFIG_REJECTED);
    admit_answer = 1'b1;
    ch_state[base_of[0]+3] = CH_DRAINING;
    start_run(0, CMD_BUSY);
    ch_state[base_of[0]+3] = CH_IDLE;
    tic_enabled[0] = 1'b0;
    start_run(0, CMD_COMMIT_LATE);
    tic_enabled[0] = 1'b1;
    repeat (20) @(posedge clk);
    if (gen_enable != '0) fail("generator enabled by a refused start");
    if (irq_abort_count != 0 || irq_done_count != 0) fail("interrupt from a refused start");

    // One whole run and one right after it, then both bands at once on the
    // large build
    full_run(0, base_of[0], 14);
    spaced_run(0, base_of[0], 14);
    if (NUM_BANDS > 1) begin
      fork
        full_run(0, base_of[0], 14);
        full_run(1, base_of[1], 14);
      join
    end

    // Batches of five: 5, 5 and 4 slots, with a busy commit on the way. The
    // stop events take long to leave the chain here, so a batch that started
    // before its channels are idle again would be refused with BUSY.
    commit_busy_left = 3;
    release_delay = 400;
    full_run(0, base_of[0], 5);
    wait_idle_channels();
    release_delay = 30;

    wait_idle_channels();
    if (commit_busy_left != 0) fail("busy commit answers not used up");

    // Write lock during a run, and the host abort. Results now come late, so
    // every abort below lands before the commit.
    result_delay = 6000;
    set_band(0, base_of[0], 14, 9);
    abort_before   = irq_abort_count;
    commits_before = commits_seen[0];
    start_run(0, CMD_OK);
    write_reg(band_reg(0, REG_CAL_LATENCY), 32'd3, CMD_WRITE_LOCKED);
    write_reg(curve_reg(0, 1'b1, 13), 32'd3, CMD_WRITE_LOCKED);
    write_reg(curve_reg(0, 1'b0, 5), 32'd3, CMD_WRITE_LOCKED);
    read_reg(curve_reg(0, 1'b0, 5), value);
    if (value != curve_value(0, 1'b0, 5)) fail("locked CAL_CURVE_C1 write changed the register");
    if (NUM_BANDS > 1) begin
      write_reg(curve_reg(1, 1'b0, 5), curve_value(1, 1'b0, 5), CMD_OK);
    end
    start_run(0, CMD_BUSY);
    wait_phase(0, 2, 6000);
    repeat (500) @(posedge clk);
    abort_run(0);
    expect_abort(0, base_of[0], 14, CAL_OUT_HOST, commits_before);
    check_stop_reasons(base_of[0], 14, STOP_CAL_ABORT);
    if (irq_abort_count != abort_before + 1) fail("no abort interrupt");
    wait_idle_channels();

    // A reserved channel stopped by the host
    commits_before = commits_seen[0];
    start_run(0, CMD_OK);
    wait_phase(0, 2, 6000);
    repeat (800) @(posedge clk);
    ch_state[base_of[0]+2] = CH_DRAINING;
    emit_stop(base_of[0] + 2, STOP_HOST);
    release_later(base_of[0] + 2);
    expect_abort(0, base_of[0], 14, CAL_OUT_CHANNEL, commits_before);
    wait_idle_channels();

    // A channel stop with INPUT_LOST alone is no cause, the input-lost pulse is
    commits_before = commits_seen[0];
    start_run(0, CMD_OK);
    wait_phase(0, 2, 6000);
    repeat (800) @(posedge clk);
    ch_state[base_of[0]+1] = CH_DRAINING;
    emit_stop(base_of[0] + 1, STOP_INPUT_LOST);
    release_later(base_of[0] + 1);
    @(negedge clk);
    input_lost[0] = 1'b1;
    @(negedge clk);
    input_lost[0] = 1'b0;
    expect_abort(0, base_of[0], 14, CAL_OUT_INPUT_LOST, commits_before);
    wait_idle_channels();

    // An ADC reset, with the input-lost pulse first and no S1
    commits_before = commits_seen[0];
    drop_s1[0] = 1'b1;
    start_run(0, CMD_OK);
    wait_phase(0, 2, 6000);
    repeat (300) @(posedge clk);
    @(negedge clk);
    input_lost[0] = 1'b1;
    @(negedge clk);
    input_lost[0] = 1'b0;
    repeat (3) @(negedge clk);
    adc_in_reset[0] = 1'b1;
    repeat (20) @(negedge clk);
    adc_in_reset[0] = 1'b0;
    expect_abort(0, base_of[0], 14, CAL_OUT_ADC_RESET, commits_before);
    check_without_s1(0);

    // The scheduler refuses a start
    commits_before  = commits_seen[0];
    refuse_start_ch = base_of[0] + 4;
    start_run(0, CMD_OK);
    expect_abort(0, base_of[0], 14, CAL_OUT_START, commits_before);
    refuse_start_ch = -1;
    for (int channel = base_of[0]; channel < base_of[0] + 4; channel++) begin
      if (last_stop_reason[channel] != STOP_CAL_ABORT)
        fail("started channel not stopped after a refused start");
    end
    wait_idle_channels();

    // Timeout: no results come
    commits_before = commits_seen[0];
    results_auto   = 0;
    write_reg(band_reg(0, REG_CAL_TIMEOUT), 32'd20000, CMD_OK);
    start_run(0, CMD_OK);
    expect_abort(0, base_of[0], 14, CAL_OUT_TIMEOUT, commits_before);
    results_auto = 1;
    write_reg(band_reg(0, REG_CAL_TIMEOUT), 32'd8325000, CMD_OK);
    wait_idle_channels();

    // A committed run whose S1 never comes ends with cause MARKER and the
    // abort interrupt, and its interval ends at the sample index
    commits_before = commits_seen[0];
    abort_before = irq_abort_count;
    drop_s1[0] = 1'b1;
    start_run(0, CMD_OK);
    wait_phase(0, 2, 6000);
    while (dut.run_busy[0]) @(posedge clk);
    index_held[0] = 1'b1;
    expect_outcome(0, CAL_OUT_MARKER);
    if (commits_seen[0] != commits_before + 1) fail("run without S1 did not commit");
    repeat (4) @(posedge clk);
    if (irq_abort_count != abort_before + 1) fail("run without S1 raised no abort interrupt");
    check_without_s1(0);

    // Its S1 comes late, behind a held input FIFO. The index first passes the
    // spacing mark, and an input-lost pulse then moves the guard on. The next
    // run keeps the generator off until the sample index has passed the guard,
    // although the index has moved since it was accepted, and its S0 is its
    // own marker.
    late_index = sample_index[0];
    index_held[0] = 1'b0;
    while (sample_index[0] < spacing_mark[0] + 48'd32) @(posedge clk);
    @(negedge clk);
    input_lost[0] = 1'b1;
    @(negedge clk);
    input_lost[0] = 1'b0;
    index_held[0] = 1'b1;
    start_run(0, CMD_OK);
    repeat (600) @(posedge clk);
    index_held[0] = 1'b0;
    repeat (24) @(posedge clk);
    index_held[0] = 1'b1;
    repeat (200) @(posedge clk);
    if (gen_enable[0]) fail("generator enabled while a late marker could still arrive");
    @(negedge clk);
    marker_valid[0] = 1'b1;
    marker_index[0] = late_index;
    @(negedge clk);
    marker_valid[0] = 1'b0;
    index_held[0] = 1'b0;
    wait_phase(0, 2, 6000);
    if (cal_start[0] == late_index || cal_start[0] != s0_given[0])
      fail($sformatf("S0 %0d after the late marker at %0d, generator marker at %0d", cal_start[0],
                     late_index, s0_given[0]));
    while (dut.run_busy[0]) @(posedge clk);
    expect_outcome(0, CAL_OUT_DONE);
    wait_idle_channels();

    // Core reset in a run: everything back to reset values, generators off
    start_run(0, CMD_OK);
    wait_phase(0, 2, 6000);
    repeat (100) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (gen_enable != '0) fail("generator enabled after a core reset");
    read_reg(band_reg(0, REG_CAL_STATUS), value);
    if (value != '0) fail("CAL_STATUS not reset by the core reset");
    read_reg(band_reg(0, REG_CAL_LATENCY), value);
    if (value != '0) fail("CAL_LATENCY not reset by the core reset");

    repeat (50) @(posedge clk);
    if (errors == 0)
      $display(
          "PASS: calibration sequencer, %0d runs done, %0d aborted", irq_done_count, irq_abort_count
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
