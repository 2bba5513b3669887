// Calibration sequencer
//
// We hold the calibration register window, judge the CAL_CMD starts and run
// one jsh_cal_run per band. The runs share the scheduler's command and query
// ports and the NCO bank's commit port, which we hand to one requester at a
// time, band 0 first, for as long as its request waits for an answer. A start
// is judged on the arguments, then on an admission and idle query of its
// reserved channels, and answers the register write once the query is back.
module jsh_cal_seq
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Bands
    input slot_cfg_t [NUM_BANDS-1:0]                i_slot_cfg,
    input block_t                                   i_writer_block[NUM_BANDS],
    input sidx_t                                    i_sample_index[NUM_BANDS],
    input logic      [NUM_BANDS-1:0]                i_marker_valid,
    input sidx_t                                    i_marker_index[NUM_BANDS],
    input logic      [NUM_BANDS-1:0]                i_input_lost,
    input logic      [NUM_BANDS-1:0]                i_adc_in_reset,
    input logic      [NUM_BANDS-1:0][TIC_NUM_W-1:0] i_tic_count,
    input logic      [NUM_BANDS-1:0]                i_tic_enabled,

    // Scheduler
    input  logic         i_stop_valid,
    input  ch_t          i_stop_ch,
    input  stop_reason_e i_stop_reason,
    output logic         o_cmd_valid,
    output cal_cmd_t     o_cmd,
    input  logic         i_cmd_done,
    input  cmd_result_e  i_cmd_result,
    output logic         o_query_valid,
    output cal_query_t   o_query,
    input  logic         i_query_done,
    input  logic         i_query_idle,
    input  logic         i_query_admit,

    // NCO bank
    output logic        o_commit_valid,
    output cal_commit_t o_commit,
    input  logic        i_commit_done,
    input  cmd_result_e i_commit_result,

    // Loop processor
    input  logic                        i_result_valid,
    input  cal_result_t                 i_result,
    output logic        [NUM_BANDS-1:0] o_cal_active,
    output sidx_t                       o_cal_start    [NUM_BANDS],
    output sidx_t                       o_cal_end      [NUM_BANDS],
    output logic        [          3:0] o_cal_epoch0   [NUM_BANDS],
    output logic        [NUM_BANDS-1:0] o_cal_first_odd,
    output cal_coef_t                   o_cal_c1       [NUM_BANDS][NUM_SLOTS],
    output cal_coef_t                   o_cal_c3       [NUM_BANDS][NUM_SLOTS],

    // Generators
    output logic [NUM_BANDS-1:0]                            o_gen_enable,
    output logic [NUM_BANDS-1:0][NUM_SLOTS-1:0][FREQ_W-1:0] o_gen_words,
    output logic [NUM_BANDS-1:0][   FREQ_W-1:0]             o_gen_chip_rate,
    output logic [NUM_BANDS-1:0][NUM_SLOTS-1:0][       3:0] o_gen_batch,
    output logic [NUM_BANDS-1:0][           7:0]             o_gen_window,
    output logic [NUM_BANDS-1:0][           3:0]             o_gen_batches,
    input  logic [NUM_BANDS-1:0]                            i_gen_running,
    input  logic [NUM_BANDS-1:0]                            i_gen_ready,

    output logic o_irq_done,
    output logic o_irq_abort
);

  localparam int OFFSET_W = 10;
  localparam int REG_W = 6;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BASE = WIN_CAL;
  localparam int REQUESTERS = NUM_BANDS + 1;
  localparam int JUDGE = NUM_BANDS;
  localparam logic [CH_W-1:0] COUNT_RESET = CH_W'(NUM_SLOTS);
  localparam logic [HALF_SPACING_W-1:0] HALF_SPACING_RESET = 16'd1638;
  localparam logic [7:0] WINDOW_RESET = 8'd20;
  localparam cal_coef_t C1_RESET = -32'sd62259;
  localparam int CURVE_BAND_LSB = $clog2(CAL_CURVE_BAND_STRIDE);
  localparam int CURVE_KIND_BIT = $clog2(REG_CAL_CURVE_C3 - REG_CAL_CURVE_C1);
  localparam int CURVE_SLOT_LSB = $clog2(CAL_CURVE_SLOT_STRIDE);
  localparam logic [31:0] TIMEOUT_RESET = 32'd8325000;
  localparam logic [1:0] OP_CAL_START = 2'd1;
  localparam logic [1:0] OP_CAL_ABORT = 2'd2;

  // Registers of each band
  logic [CH_W-1:0] base_r[NUM_BANDS];
  logic [3:0] count_r[NUM_BANDS];
  logic [HALF_SPACING_W-1:0] half_r[NUM_BANDS];
  logic [7:0] window_r[NUM_BANDS];
  logic [3:0] window_code[NUM_BANDS];
  logic [NUM_BANDS-1:0] window_ok;
  cal_coef_t c1_r[NUM_BANDS][NUM_SLOTS];
  cal_coef_t c3_r[NUM_BANDS][NUM_SLOTS];
  logic [7:0] latency_r[NUM_BANDS];
  logic [31:0] timeout_r[NUM_BANDS];

  // Run status
  logic [NUM_BANDS-1:0] run_busy;
  logic [2:0] run_phase[NUM_BANDS];
  logic [3:0] run_outcome[NUM_BANDS];
  logic [NUM_BANDS-1:0] run_s1_seen;
  logic [3:0] run_batch[NUM_BANDS];
  logic [NUM_SLOTS-1:0] run_solved[NUM_BANDS];
  sidx_t run_s0[NUM_BANDS];
  sidx_t run_s1[NUM_BANDS];
  logic [TIC_NUM_W-1:0] run_commit_tic[NUM_BANDS];
  block_t run_batch_block[NUM_BANDS];
  logic [NUM_BANDS-1:0] run_irq_done;
  logic [NUM_BANDS-1:0] run_irq_abort;
  logic [NUM_BANDS-1:0] run_start;
  logic [NUM_BANDS-1:0] run_abort;

  // Shared port requests, one per band and the judge for queries
  logic [NUM_BANDS-1:0] cmd_request;
  cal_cmd_t cmd_of[NUM_BANDS];
  logic [NUM_BANDS-1:0] cmd_done_to;
  logic [REQUESTERS-1:0] query_request;
  cal_query_t query_of[REQUESTERS];
  logic [REQUESTERS-1:0] query_done_to;
  logic [NUM_BANDS-1:0] commit_request;
  cal_commit_t commit_of[NUM_BANDS];
  logic [NUM_BANDS-1:0] commit_done_to;

  // Ports are quiet in reset and in the cycle after
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Command, query and commit ports
  jsh_cal_port_owner #(
      .REQUESTERS(NUM_BANDS),
      .T         (cal_cmd_t)
  ) u_cmd_port (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_live   (live_r),
      .i_request(cmd_request),
      .i_data   (cmd_of),
      .o_valid  (o_cmd_valid),
      .o_data   (o_cmd),
      .i_done   (i_cmd_done),
      .o_done_to(cmd_done_to)
  );

  jsh_cal_port_owner #(
      .REQUESTERS(REQUESTERS),
      .T         (cal_query_t)
  ) u_query_port (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_live   (live_r),
      .i_request(query_request),
      .i_data   (query_of),
      .o_valid  (o_query_valid),
      .o_data   (o_query),
      .i_done   (i_query_done),
      .o_done_to(query_done_to)
  );

  jsh_cal_port_owner #(
      .REQUESTERS(NUM_BANDS),
      .T         (cal_commit_t)
  ) u_commit_port (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_live   (live_r),
      .i_request(commit_request),
      .i_data   (commit_of),
      .o_valid  (o_commit_valid),
      .o_data   (o_commit),
      .i_done   (i_commit_done),
      .o_done_to(commit_done_to)
  );

  // Register decode
  logic reg_in_window;
  logic [OFFSET_W-1:0] offset;
  logic [3:0] block_index;
  logic [REG_W-1:0] reg_offset;
  logic is_cmd;
  logic band_ok;
  logic [BAND_W-1:0] req_band;
  logic aligned;

  assign reg_in_window = i_reg_req.addr[REG_ADDR_W-1:OFFSET_W] == WINDOW_BASE[REG_ADDR_W-1:OFFSET_W];
  assign offset = i_reg_req.addr[OFFSET_W-1:0];
  assign block_index = offset[OFFSET_W-1:REG_W];
  assign reg_offset = offset[REG_W-1:0];
  assign aligned = offset[1:0] == 2'b00;
  assign is_cmd = offset == REG_CAL_CMD[OFFSET_W-1:0];
  assign band_ok = block_index >= 4'd1 && int'(block_index) <= NUM_BANDS;
  assign req_band = BAND_W'(block_index - 4'd1);

  // Curve decode
  logic curve_area;
  logic curve_ok;
  logic [BAND_W-1:0] curve_band;
  logic curve_is_c3;
  slot_idx_t curve_slot;

  assign curve_area = offset[OFFSET_W-1:CURVE_BAND_LSB+1] ==
      REG_CAL_CURVE_C1[OFFSET_W-1:CURVE_BAND_LSB+1];
  assign curve_band = BAND_W'(offset[CURVE_BAND_LSB]);
  assign curve_is_c3 = offset[CURVE_KIND_BIT];
  assign curve_slot = offset[CURVE_SLOT_LSB+:SLOT_IDX_W];
  assign curve_ok = curve_area && aligned && int'(offset[CURVE_BAND_LSB]) < NUM_BANDS &&
      int'(curve_slot) < NUM_SLOTS;

  // Band rows by loop, so that a band past the build reads zero
  logic [REG_DATA_W-1:0] read_data;
  logic read_hit;
  logic writable;
  logic band_busy;

  always_comb begin
    read_data = '0;
    read_hit  = 1'b0;
    writable  = 1'b0;
    band_busy = 1'b0;
    if (is_cmd) begin
      read_hit = 1'b1;
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (band_ok && int'(req_band) == band && aligned) begin
        band_busy = run_busy[band];
        read_hit  = 1'b1;
        case (REG_ADDR_W'(reg_offset) + REG_CAL_CHANNELS)
          REG_CAL_CHANNELS: begin
            read_data = {half_r[band], 4'b0, count_r[band], 2'b0, base_r[band]};
            writable  = 1'b1;
          end
          REG_CAL_WINDOW: begin
            read_data = 32'(window_r[band]);
            writable  = 1'b1;
          end
          REG_CAL_LATENCY: begin
            read_data = 32'(latency_r[band]);
            writable  = 1'b1;
          end
          REG_CAL_TIMEOUT: begin
            read_data = timeout_r[band];
            writable  = 1'b1;
          end
          REG_CAL_STATUS: begin
            read_data[2:0] = run_phase[band];
            read_data[3] = run_s1_seen[band];
            read_data[7:4] = run_outcome[band];
            read_data[11:8] = run_batch[band];
            read_data[29:16] = run_solved[band];
          end
          REG_CAL_S0_LO: read_data = run_s0[band][31:0];
          REG_CAL_S0_HI: read_data = 32'(run_s0[band][SAMPLE_IDX_W-1:32]);
          REG_CAL_S1_LO: read_data = run_s1[band][31:0];
          REG_CAL_S1_HI: read_data = 32'(run_s1[band][SAMPLE_IDX_W-1:32]);
          REG_CAL_COMMIT_TIC: read_data = run_commit_tic[band];
          REG_CAL_BATCH_BLOCK_LO: read_data = run_batch_block[band][31:0];
          REG_CAL_BATCH_BLOCK_HI: read_data = 32'(run_batch_block[band][BLOCK_W-1:32]);
          REG_CAL_END_LO: read_data = o_cal_end[band][31:0];
          REG_CAL_END_HI: read_data = 32'(o_cal_end[band][SAMPLE_IDX_W-1:32]);
          default: read_hit = 1'b0;
        endcase
      end
      if (curve_ok && int'(curve_band) == band) begin
        band_busy = run_busy[band];
        read_hit  = 1'b1;
        writable  = 1'b1;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (int'(curve_slot) == slot) begin
            read_data = curve_is_c3 ? c3_r[band][slot] : c1_r[band][slot];
          end
        end
      end
    end
    if (!reg_in_window) begin
      read_hit  = 1'b0;
      read_data = '0;
    end
  end

  // Start judge
  typedef enum logic [1:0] {
    J_IDLE,
    J_QUERY,
    J_DECIDE
  } judge_e;

  judge_e judge_r;
  logic [BAND_W-1:0] judge_band_r;
  logic judge_admit_r;
  logic judge_idle_r;
  logic rsp_valid_r;
  logic [REG_DATA_W-1:0] rsp_rdata_r;
  logic rsp_error_r;
  logic rsp_refused_r;
  logic take;

  assign take = live_r && i_reg_req.valid && !rsp_valid_r && judge_r == J_IDLE;

  // Arguments of a start of the requested band
  logic [1:0] cmd_op;
  logic [BAND_W-1:0] cmd_band;
  logic cmd_band_ok;
  logic start_bad;
  logic [CH_W:0] cmd_end;
  logic [CH_W-1:0] cmd_base;
  logic [3:0] cmd_count;
  logic cmd_window_ok;
  logic cmd_window_grid20;
  logic cmd_run_busy;
  logic cmd_gen_running;
  logic cmd_gen_ready;
  logic cmd_tic_enabled;

  assign cmd_op = i_reg_req.wdata[1:0];
  assign cmd_band = BAND_W'(i_reg_req.wdata[4]);
  assign cmd_band_ok = int'(cmd_band) < NUM_BANDS;

  // Window code EW / 10 - 1 of each band, odd for a multiple of 20
  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      window_code[band] = '0;
      window_ok[band] = 1'b0;
      for (int tens = 1; tens <= 16; tens++) begin
        if (int'(window_r[band]) == 10 * tens) begin
          window_code[band] = 4'(tens - 1);
          window_ok[band] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    cmd_base  = '0;
    cmd_count = '0;
    cmd_window_ok = 1'b0;
    cmd_window_grid20 = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (int'(cmd_band) == band) begin
        cmd_base  = base_r[band];
        cmd_count = count_r[band];
        cmd_window_ok = window_ok[band];
        cmd_window_grid20 = window_code[band][0];
      end
    end
    cmd_end = (CH_W + 1)'(cmd_base) + (CH_W + 1)'(cmd_count);
    start_bad = !cmd_band_ok || cmd_count == '0 || int'(cmd_count) > NUM_SLOTS ||
        int'(cmd_end) > NUM_CHANNELS || !cmd_window_ok ||
        (int'(cmd_count) > 10 && !cmd_window_grid20);
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (int'(cmd_band) != band && run_busy[band] &&
          int'(cmd_base) < int'(base_r[band]) + int'(count_r[band]) &&
          int'(base_r[band]) < int'(cmd_end)) begin
        start_bad = 1'b1;
      end
    end
  end

  always_comb begin
    cmd_run_busy = 1'b0;
    cmd_gen_running = 1'b0;
    cmd_gen_ready = 1'b0;
    cmd_tic_enabled = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (int'(judge_band_r) == band) begin
        cmd_run_busy = run_busy[band];
        cmd_gen_running = i_gen_running[band];
        cmd_gen_ready = i_gen_ready[band];
        cmd_tic_enabled = i_tic_enabled[band];
      end
    end
  end

  // Query of the judge
  always_comb begin
    query_request[JUDGE]  = judge_r == J_QUERY;
    query_of[JUDGE].band  = judge_band_r;
    query_of[JUDGE].count = '0;
    query_of[JUDGE].mask  = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (int'(judge_band_r) == band) begin
        query_of[JUDGE].count = CH_W'(count_r[band]);
        for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
          query_of[JUDGE].mask[channel] = channel >= int'(base_r[band]) &&
              channel < int'(base_r[band]) + int'(count_r[band]);
        end
      end
    end
  end

  // Requests, responses and register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_r <= J_IDLE;
      judge_band_r <= '0;
      judge_admit_r <= 1'b0;
      judge_idle_r <= 1'b0;
      rsp_valid_r <= 1'b0;
      rsp_rdata_r <= '0;
      rsp_error_r <= 1'b0;
      rsp_refused_r <= 1'b0;
      run_start <= '0;
      run_abort <= '0;
      for (int band = 0; band < NUM_BANDS; band++) begin
        base_r[band]   <= '0;
        count_r[band]  <= 4'(COUNT_RESET);
        half_r[band]   <= HALF_SPACING_RESET;
        window_r[band] <= WINDOW_RESET;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          c1_r[band][slot] <= C1_RESET;
          c3_r[band][slot] <= '0;
        end
        latency_r[band] <= '0;
        timeout_r[band] <= TIMEOUT_RESET;
      end
    end else begin
      rsp_valid_r <= 1'b0;
      run_start   <= '0;
      run_abort   <= '0;

      if (take) begin
        rsp_rdata_r   <= '0;
        rsp_error_r   <= 1'b0;
        rsp_refused_r <= 1'b0;
        if (!read_hit) begin
          rsp_valid_r <= 1'b1;
          rsp_error_r <= 1'b1;
        end else if (!i_reg_req.write) begin
          rsp_valid_r <= 1'b1;
          rsp_rdata_r <= read_data;
        end else if (is_cmd) begin
          if (cmd_op == OP_CAL_START && !start_bad) begin
            judge_r <= J_QUERY;
            judge_band_r <= cmd_band;
          end else if (cmd_op == OP_CAL_ABORT && cmd_band_ok) begin
            rsp_valid_r <= 1'b1;
            for (int band = 0; band < NUM_BANDS; band++) begin
              if (int'(cmd_band) == band) begin
                run_abort[band] <= run_busy[band];
              end
            end
          end else begin
            rsp_valid_r   <= 1'b1;
            rsp_refused_r <= 1'b1;
            rsp_rdata_r   <= 32'(CMD_BAD_ARG);
          end
        end else if (writable && band_busy) begin
          rsp_valid_r   <= 1'b1;
          rsp_refused_r <= 1'b1;
          rsp_rdata_r   <= 32'(CMD_WRITE_LOCKED);
        end else begin
          rsp_valid_r <= 1'b1;
          for (int band = 0; band < NUM_BANDS; band++) begin
            if (writable && band_ok && int'(req_band) == band) begin
              case (REG_ADDR_W'(reg_offset) + REG_CAL_CHANNELS)
                REG_CAL_CHANNELS: begin
                  base_r[band]   <= i_reg_req.wdata[CH_W-1:0];
                  count_r[band]  <= i_reg_req.wdata[11:8];
                  half_r[band]   <= i_reg_req.wdata[31:16];
                end
                REG_CAL_WINDOW: window_r[band] <= i_reg_req.wdata[7:0];
                REG_CAL_LATENCY: latency_r[band] <= i_reg_req.wdata[7:0];
                REG_CAL_TIMEOUT: timeout_r[band] <= i_reg_req.wdata;
                default: ;
              endcase
            end
            for (int slot = 0; slot < NUM_SLOTS; slot++) begin
              if (curve_ok && int'(curve_band) == band && int'(curve_slot) == slot) begin
                if (curve_is_c3) begin
                  c3_r[band][slot] <= i_reg_req.wdata;
                end else begin
                  c1_r[band][slot] <= i_reg_req.wdata;
                end
              end
            end
          end
        end
      end

      case (judge_r)
        J_QUERY: begin
          if (query_done_to[JUDGE]) begin
            judge_r <= J_DECIDE;
            judge_admit_r <= i_query_admit;
            judge_idle_r <= i_query_idle;
          end
        end
        J_DECIDE: begin
          cmd_result_e code;
          code = CMD_OK;
          if (!judge_admit_r) code = CMD_CONFIG_REJECTED;
          else if (cmd_run_busy || cmd_gen_running || !cmd_gen_ready || !judge_idle_r) begin
            code = CMD_BUSY;
          end else if (!cmd_tic_enabled) code = CMD_COMMIT_LATE;
          judge_r <= J_IDLE;
          rsp_valid_r <= 1'b1;
          rsp_refused_r <= code != CMD_OK;
          rsp_rdata_r <= (code != CMD_OK) ? 32'(code) : '0;
          for (int band = 0; band < NUM_BANDS; band++) begin
            if (int'(judge_band_r) == band) begin
              run_start[band] <= code == CMD_OK;
            end
          end
        end
        default: ;
      endcase
    end
  end

  assign o_reg_rsp.valid   = rsp_valid_r;
  assign o_reg_rsp.rdata   = rsp_rdata_r;
  assign o_reg_rsp.error   = rsp_error_r;
  assign o_reg_rsp.refused = rsp_refused_r;

  // Run controllers
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_run
    logic marker_valid;
    logic input_lost;
    logic adc_in_reset;

    assign marker_valid = i_marker_valid[band];
    assign input_lost   = i_input_lost[band];
    assign adc_in_reset = i_adc_in_reset[band];

    jsh_cal_run #(
        .BAND(band)
    ) u_run (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_start        (run_start[band]),
        .i_abort        (run_abort[band]),
        .i_base         (base_r[band]),
        .i_count        (count_r[band]),
        .i_half_spacing (half_r[band]),
        .i_window       (window_r[band]),
        .i_window_code  (window_code[band]),
        .i_latency      (latency_r[band]),
        .i_timeout      (timeout_r[band]),
        .i_slot_cfg     (i_slot_cfg[band]),
        .i_writer_block (i_writer_block[band]),
        .i_sample_index (i_sample_index[band]),
        .i_marker_valid (marker_valid),
        .i_marker_index (i_marker_index[band]),
        .i_input_lost   (input_lost),
        .i_adc_in_reset (adc_in_reset),
        .i_tic_count    (i_tic_count[band]),
        .i_stop_valid   (i_stop_valid),
        .i_stop_ch      (i_stop_ch),
        .i_stop_reason  (i_stop_reason),
        .i_result_valid (i_result_valid),
        .i_result       (i_result),
        .o_cmd_valid    (cmd_request[band]),
        .o_cmd          (cmd_of[band]),
        .i_cmd_done     (cmd_done_to[band]),
        .i_cmd_result   (i_cmd_result),
        .o_query_valid  (query_request[band]),
        .o_query        (query_of[band]),
        .i_query_done   (query_done_to[band]),
        .i_query_idle   (i_query_idle),
        .o_commit_valid (commit_request[band]),
        .o_commit       (commit_of[band]),
        .i_commit_done  (commit_done_to[band]),
        .i_commit_result(i_commit_result),
        .o_gen_enable   (o_gen_enable[band]),
        .o_carr_words   (o_gen_words[band]),
        .o_chip_rate    (o_gen_chip_rate[band]),
        .o_slot_batch   (o_gen_batch[band]),
        .o_window       (o_gen_window[band]),
        .o_batches      (o_gen_batches[band]),
        .i_gen_running  (i_gen_running[band]),
        .o_cal_active   (o_cal_active[band]),
        .o_cal_start    (o_cal_start[band]),
        .o_cal_end      (o_cal_end[band]),
        .o_window_code  (o_cal_epoch0[band]),
        .o_busy         (run_busy[band]),
        .o_phase        (run_phase[band]),
        .o_outcome      (run_outcome[band]),
        .o_s1_seen      (run_s1_seen[band]),
        .o_batch        (run_batch[band]),
        .o_solved       (run_solved[band]),
        .o_s0           (run_s0[band]),
        .o_s1           (run_s1[band]),
        .o_commit_tic   (run_commit_tic[band]),
        .o_batch_block  (run_batch_block[band]),
        .o_irq_done     (run_irq_done[band]),
        .o_irq_abort    (run_irq_abort[band])
    );

    // The solve no longer uses the slot parity, which stays on the port
    assign o_cal_first_odd[band] = i_slot_cfg[band].first_slot[0];
    assign o_cal_c1[band] = c1_r[band];
    assign o_cal_c3[band] = c3_r[band];
  end

  assign o_irq_done  = |run_irq_done;
  assign o_irq_abort = |run_irq_abort;

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  property p_rsp_pulse;
    @(posedge i_clk) disable iff (!past_valid) o_reg_rsp.valid |=> !o_reg_rsp.valid;
  endproperty
  a_rsp_pulse :
  assert property (p_rsp_pulse);

  property p_rsp_has_request;
    @(posedge i_clk) disable iff (!reset_done) o_reg_rsp.valid |-> i_reg_req.valid;
  endproperty
  a_rsp_has_request :
  assert property (p_rsp_has_request);

  // Valid drops for a cycle after each response, or a held request looks new
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  property p_no_request_after_reset;
    @(posedge i_clk) $rose(
        i_rst_n
    ) |-> !o_cmd_valid && !o_query_valid && !o_commit_valid;
  endproperty
  a_no_request_after_reset :
  assert property (p_no_request_after_reset);
`endif

endmodule
