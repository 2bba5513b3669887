// Functional coverage of what the testbench sees at the ports, in memory and in register reads

class jsh_coverage;
  // Host view gathered from the bus
  bit [31:0] staged_cfg = 0;
  longint unsigned staged_block = 0;
  bit [31:0] cmd_word = 0;
  bit cmd_waiting = 0;
  longint unsigned writer_seen[MAX_BANDS];
  int channel_band[NUM_CHANNELS];
  int channel_profile[NUM_CHANNELS];
  bit busy_seen[NUM_CHANNELS];
  longint unsigned update_block[NUM_CHANNELS];
  bit update_open[NUM_CHANNELS];
  bit sync_seen[NUM_CHANNELS];
  bit lock_seen[NUM_CHANNELS];
  int coherent_ms[NUM_PROFILES];
  int band_khz[MAX_BANDS];
  int core_khz = 333000;
  longint unsigned tic_base[MAX_BANDS];
  longint unsigned tic_period[MAX_BANDS];
  bit tic_enable[MAX_BANDS];
  longint unsigned tic_count[MAX_BANDS];
  bit writer_stopped = 0;
  bit [31:0] dropped_before = 0;
  bit [31:0] input_dropped[MAX_BANDS];
  int ring_size = 0;

  covergroup band_config with function sample(int rate_khz, bit whole_chips, int width,
                                               int encoding, int if_offset_khz, int first_slot,
                                               int doppler_khz, int band);
    option.per_instance = 1;
    rate: coverpoint rate_khz {
      bins rate_8 = {8000};
      bins rate_8_to_16 = {[8001 : 16367]};
      bins rate_16368 = {16368};
      bins rate_16_to_20 = {[16369 : 20000]};
      bins rate_20_to_30 = {[20001 : 30000]};
      bins rate_30_to_40 = {[30001 : 39999]};
      bins rate_40 = {40000};
    }
    samples_per_chip: coverpoint whole_chips {bins fractional = {0}; bins whole = {1};}
    adc_width: coverpoint width {bins bits[] = {[1 : 4]};}
    adc_encoding: coverpoint encoding {
      bins sign_magnitude = {0};
      bins twos_complement = {1};
      bins offset_binary = {2};
    }
    format: cross adc_width, adc_encoding;
    if_offset: coverpoint if_offset_khz {
      bins below = {[-4000 : -1]};
      bins plan = {0};
      bins above = {[1 : 4000]};
    }
    slot_range: coverpoint first_slot {bins first[] = {[-9 : -5]};}
    doppler_window: coverpoint doppler_khz {
      bins khz_5 = {5};
      bins khz_10 = {10};
      bins khz_20 = {20};
      bins khz_40 = {40};
    }
    band_index: coverpoint band {bins l1 = {0}; bins l2 = {1};}
  endgroup

  covergroup run_config with function sample(int core_khz, int tic_us, bit dumps, bit statuses,
                                              int aw_pct, int w_pct, int b_delay, int fault,
                                              int load_choice, int sync_minimum, bit long_run);
    option.per_instance = 1;
    core_clock: coverpoint core_khz {
      bins nominal = {333000};
      bins reduced = {[200000 : 332999]};
    }
    tic_period: coverpoint tic_us {bins below_1ms = {[550 : 999]}; bins from_1ms = {[1000 : 2000]};}
    dump_records: coverpoint dumps {bins off = {0}; bins on = {1};}
    status_records: coverpoint statuses {bins off = {0}; bins on = {1};}
    record_types: cross dump_records, status_records;
    aw_ready: coverpoint aw_pct {
      bins heavy = {[20 : 49]};
      bins light = {[50 : 99]};
      bins none = {100};
    }
    w_ready: coverpoint w_pct {
      bins heavy = {[20 : 49]};
      bins light = {[50 : 99]};
      bins none = {100};
    }
    response_delay: coverpoint b_delay {bins none = {0}; bins some = {[1 : 30]};}
    fault_kind: coverpoint fault {
      bins none = {FAULT_NONE};
      bins aw_stall = {FAULT_AW_STALL};
      bins record_slverr = {FAULT_REC_SLVERR};
      bins record_decerr = {FAULT_REC_DECERR};
      bins adc_reset = {FAULT_ADC_RESET};
    }
    load: coverpoint load_choice {bins below_limit = {0}; bins at_limit = {1}; bins past_limit = {2};}
    sync_min: coverpoint sync_minimum {bins one = {1}; bins eight = {8}; bins reset_value = {200};}
    length: coverpoint long_run {bins short = {0}; bins long = {1};}
  endgroup

  covergroup channel_config with function sample(int mode, int profile, int half_spacing,
                                                  bit off_signal);
    option.per_instance = 1;
    loop_mode: coverpoint mode {bins closed = {MODE_CLOSED}; bins open = {MODE_OPEN};}
    loop_profile: coverpoint profile {bins profiles[] = {[0 : 3]};}
    mode_profile: cross loop_mode, loop_profile;
    spacing: coverpoint half_spacing {
      bins chip_0_05 = {1638};
      bins below_0_2 = {[1639 : 6553]};
      bins below_0_6 = {[6554 : 19660]};
      bins below_1 = {[19661 : 32767]};
      bins chip_1 = {32768};
    }
    signal: coverpoint off_signal {bins on_truth = {0}; bins code_offset = {1};}
  endgroup

  covergroup start_result with function sample(int code);
    option.per_instance = 1;
    result: coverpoint code {
      bins ok = {CMD_OK};
      bins config_rejected = {CMD_CONFIG_REJECTED};
      bins start_late = {CMD_START_LATE};
      bins busy = {CMD_BUSY};
      bins bad_arg = {CMD_BAD_ARG};
    }
  endgroup

  covergroup stop_result with function sample(int code);
    option.per_instance = 1;
    result: coverpoint code {
      bins ok = {CMD_OK};
      bins stop_late = {CMD_STOP_LATE};
      bins bad_arg = {CMD_BAD_ARG};
      bins not_active = {CMD_NOT_ACTIVE};
    }
  endgroup

  covergroup update_result with function sample(int code);
    option.per_instance = 1;
    result: coverpoint code {
      bins ok = {CMD_OK};
      bins busy = {CMD_BUSY};
      bins update_late = {CMD_UPDATE_LATE};
      bins bad_arg = {CMD_BAD_ARG};
      bins not_active = {CMD_NOT_ACTIVE};
    }
  endgroup

  // Blocks of a command against the writer block that the host read last
  covergroup command_block with function sample(int op, int delta, bit accepted);
    option.per_instance = 1;
    start_block: coverpoint delta iff (op == OP_START) {
      bins late = {[-100000 : -15]};
      bins edge_14_below = {-14};
      bins window = {[-13 : 0]};
      bins ahead = {[1 : 100000]};
    }
    stop_block: coverpoint delta iff (op == OP_STOP) {
      bins one_below = {-1};
      bins at_writer = {0};
      bins ahead = {[1 : 100000]};
    }
    update_block: coverpoint delta iff (op == OP_UPDATE) {
      bins below = {[-100000 : -1]};
      bins at_writer = {0};
      bins ahead = {[1 : 100000]};
    }
    outcome: coverpoint accepted {bins refused = {0}; bins accepted = {1};}
    start_outcome: cross start_block, outcome;
    stop_outcome: cross stop_block, outcome;
    update_outcome: cross update_block, outcome;
  endgroup

  covergroup admission with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins start_refused_at_limit = {0};
      bins start_accepted_one_below = {1};
      bins rate_write_refused = {2};
      bins core_write_refused = {3};
    }
  endgroup

  covergroup bias_commit with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins at_tic_count = {0};
      bins one_below = {1};
      bins while_pending = {2};
      bins tic_off = {3};
    }
  endgroup

  covergroup refusal with function sample(int code, int window);
    option.per_instance = 1;
    refusal_code: coverpoint code {
      bins config_rejected = {CMD_CONFIG_REJECTED};
      bins start_late = {CMD_START_LATE};
      bins busy = {CMD_BUSY};
      bins write_locked = {CMD_WRITE_LOCKED};
      bins commit_late = {CMD_COMMIT_LATE};
      bins bad_arg = {CMD_BAD_ARG};
      bins not_active = {CMD_NOT_ACTIVE};
    }
    refusal_window: coverpoint window {
      bins nco = {2};
      bins scheduler = {4};
      bins loop = {6};
      bins measurement = {7};
      bins meander = {8};
      bins acquisition = {9};
      bins calibration = {10};
    }
  endgroup

  covergroup interrupt with function sample(int source);
    option.per_instance = 1;
    irq: coverpoint source {
      bins cmd_refused = {IRQ_CMD_REFUSED};
      bins ch_error_stop = {IRQ_CH_ERROR_STOP};
      bins timebase_b0 = {IRQ_TIMEBASE_B0};
      bins timebase_b1 = {IRQ_TIMEBASE_B1};
      bins rec_drop = {IRQ_REC_DROP};
      bins rec_axi_error = {IRQ_REC_AXI_ERROR};
      bins rec_threshold = {IRQ_REC_THRESHOLD};
      bins symbol_overflow = {IRQ_SYMBOL_OVERFLOW};
      bins acq_done = {IRQ_ACQ_DONE};
      bins acq_error = {IRQ_ACQ_ERROR};
      bins cal_done = {IRQ_CAL_DONE};
      bins cal_abort = {IRQ_CAL_ABORT};
      bins bias_committed = {IRQ_BIAS_COMMITTED};
    }
  endgroup

  covergroup record with function sample(int rtype, int band, int event_kind);
    option.per_instance = 1;
    record_type: coverpoint rtype {
      bins tic = {REC_TIC};
      bins measurement = {REC_MEAS};
      bins dump = {REC_DUMP};
      bins string_epoch = {REC_STRING};
      bins status = {REC_STATUS};
    }
    record_band: coverpoint band {bins l1 = {0}; bins l2 = {1};}
    type_band: cross record_type, record_band;
    status_event: coverpoint event_kind {
      bins start = {0};
      bins stop_host = {STOP_HOST};
      bins stop_lost = {STOP_LOST};
      bins stop_overrun = {STOP_OVERRUN};
      bins stop_input_lost = {STOP_INPUT_LOST};
      bins stop_cal_done = {STOP_CAL_DONE};
      bins stop_cal_abort = {STOP_CAL_ABORT};
      bins coasted_dump = {16};
      bins new_generation = {17};
      bins dump_on_tic_sample = {18};
      bins epoch_in_update_block = {19};
    }
  endgroup

  covergroup record_path with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins drop_fifo_full = {0};
      bins drop_writer_stopped = {1};
      bins ring_full = {2};
      bins wrap_inside_record = {3};
      bins threshold = {4};
      bins writer_stopped_slverr = {5};
      bins writer_stopped_decerr = {6};
    }
  endgroup

  covergroup axi_write with function sample(int id, int resp, bit long_stall);
    option.per_instance = 1;
    source: coverpoint id {
      bins capture = {AXI_ID_CAPTURE};
      bins records = {AXI_ID_RECORD};
      bins results = {AXI_ID_ACQ_RESULT};
    }
    response: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    source_response: cross source, response;
    stall: coverpoint long_stall {bins aw_over_1000_cycles = {1};}
  endgroup

  covergroup input_fifo with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins overrun_flag = {0};
      bins dropped_one = {1};
      bins dropped_several = {2};
      bins dropped_saturated_report = {3};
      bins generation_step = {4};
    }
  endgroup

  covergroup reset_in_traffic with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins core_reset = {0};
      bins adc_reset_b0 = {1};
      bins adc_reset_b1 = {2};
      bins register_access_first_cycle = {3};
      bins sample_offered_first_cycle_b0 = {4};
      bins sample_offered_first_cycle_b1 = {5};
    }
  endgroup

  covergroup channel_events with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins restart_after_busy = {0};
      bins stop_tic_block_before = {1};
      bins stop_tic_block_at = {2};
      bins stop_tic_block_after = {3};
      bins host_and_lost_stop_same_block = {4};
    }
  endgroup

  covergroup acq_status with function sample(int capture_state, int abort_cause, int search_state,
                                             int search_cause, bit draining);
    option.per_instance = 1;
    capture: coverpoint capture_state {
      bins idle = {0};
      bins running = {1};
      bins complete = {2};
      bins aborted = {3};
    }
    capture_abort: coverpoint abort_cause iff (capture_state == 3) {
      bins buffer_full = {1};
      bins samples_dropped = {2};
      bins generation_step = {3};
      bins write_error = {4};
      bins host_abort = {5};
    }
    search: coverpoint search_state {
      bins idle = {0};
      bins running = {1};
      bins done = {2};
      bins aborted = {3};
    }
    search_error: coverpoint search_cause iff (search_state == 3) {
      bins result_write_error = {1};
      bins readback_error = {2};
    }
    capture_draining: coverpoint draining {bins seen = {1};}
  endgroup

  covergroup acq_result with function sample(int count, bit same_row, bit adjacent_rows);
    option.per_instance = 1;
    entries: coverpoint count {
      bins cfar_fail_all = {0};
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    two_in_one_row: coverpoint same_row {bins seen = {1};}
    neighbour_rows_far_in_code: coverpoint adjacent_rows {bins seen = {1};}
  endgroup

  covergroup cal_status with function sample(int phase, int outcome, int batch, bit s1_seen);
    option.per_instance = 1;
    cal_phase: coverpoint phase {
      bins idle = {0};
      bins waiting_s0 = {1};
      bins batch_running = {2};
      bins between_batches = {3};
      bins committing = {4};
      bins stopping = {5};
    }
    cal_outcome: coverpoint outcome {
      bins none = {0};
      bins done = {1};
      bins abort_host = {2};
      bins abort_channel = {3};
      bins abort_adc_reset = {4};
      bins abort_input_lost = {5};
      bins abort_timeout = {6};
      bins abort_start = {7};
    }
    batch_count: coverpoint batch {bins first = {0}; bins second = {1}; bins later = {[2 : 15]};}
    s1: coverpoint s1_seen {bins seen = {1};}
  endgroup

  covergroup meander with function sample(int event_kind);
    option.per_instance = 1;
    events: coverpoint event_kind {
      bins symbol_sync = {0};
      bins string_lock = {1};
      bins string_unlock = {2};
      bins polarity_inverted = {3};
      bins candidate = {4};
      bins fifo_entry = {5};
      bins fifo_full = {6};
      bins fifo_overflow = {7};
    }
  endgroup

  covergroup window_switch with function sample(int coherent);
    option.per_instance = 1;
    coherent_length: coverpoint coherent {
      bins ms_1 = {1};
      bins ms_2 = {2};
      bins ms_5 = {5};
      bins ms_10 = {10};
    }
  endgroup

  function new();
    band_config = new();
    run_config = new();
    channel_config = new();
    start_result = new();
    stop_result = new();
    update_result = new();
    command_block = new();
    admission = new();
    bias_commit = new();
    refusal = new();
    interrupt = new();
    record = new();
    record_path = new();
    axi_write = new();
    input_fifo = new();
    reset_in_traffic = new();
    channel_events = new();
    acq_status = new();
    acq_result = new();
    cal_status = new();
    meander = new();
    window_switch = new();
    foreach (writer_seen[b]) begin
      writer_seen[b] = 0;
      band_khz[b] = 20000;
      tic_base[b] = 0;
      tic_period[b] = 0;
      tic_enable[b] = 0;
      tic_count[b] = 0;
      input_dropped[b] = 0;
    end
    foreach (channel_band[c]) begin
      channel_band[c] = 0;
      channel_profile[c] = 0;
      busy_seen[c] = 0;
      update_open[c] = 0;
      sync_seen[c] = 0;
      lock_seen[c] = 0;
    end
    foreach (coherent_ms[p]) coherent_ms[p] = 10;
  endfunction

  // Configuration of a random run
  function void sample_run(jsh_run_cfg cfg);
    foreach (cfg.bands[b]) begin
      if (!cfg.bands[b].used) continue;
      band_config.sample(cfg.bands[b].rate_khz, cfg.bands[b].rate_khz % 511 == 0,
                         cfg.bands[b].width, cfg.bands[b].encoding,
                         cfg.bands[b].if_offset_khz, cfg.bands[b].first_slot,
                         cfg.bands[b].doppler_khz, b);
    end
    run_config.sample(cfg.core_khz, cfg.tic_us, cfg.dump_records, cfg.status_records,
                      cfg.aw_ready_pct, cfg.w_ready_pct, cfg.b_delay_max, int'(cfg.fault),
                      cfg.load_choice, cfg.sync_minimum, cfg.long_run);
    foreach (cfg.plans[p])
      channel_config.sample(cfg.plans[p].mode, cfg.plans[p].profile,
                            cfg.plans[p].half_spacing,
                            cfg.plans[p].code_offset_quarters != 0);
  endfunction

  function int window_of(bit [15:0] addr);
    if (addr < WIN_INPUT) return 0;
    if (addr < WIN_NCO) return 1;
    if (addr < WIN_SCHED) return 2;
    if (addr < WIN_LOOP) return 4;
    if (addr < WIN_MEAS) return 6;
    if (addr < WIN_MTM) return 7;
    if (addr < WIN_ACQ) return 8;
    if (addr < WIN_CAL) return 9;
    if (addr < WIN_CHAN) return 10;
    return 11;
  endfunction

  function bit in_band_window(bit [15:0] addr, bit [15:0] window, bit [15:0] stride,
                              bit [15:0] offset, output int band);
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (addr == window + 16'(b) * stride + offset) begin
        band = b;
        return 1;
      end
    end
    return 0;
  endfunction

  function void on_write(bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    int band;
    if (addr == WIN_SCHED + REG_CMD) begin
      cmd_word = data;
      cmd_waiting = 1;
      return;
    end
    if (in_band_window(addr, WIN_NCO, NCO_BAND_STRIDE, REG_NCO_COMMIT, band)) begin
      if (!tic_enable[band]) bias_commit.sample(3);
      else if (resp == 2'b00 && longint'(data) == tic_count[band]) bias_commit.sample(0);
      else if (resp != 2'b00 && longint'(data) + 1 == tic_count[band]) bias_commit.sample(1);
      return;
    end
    if (resp != 2'b00) return;
    case (addr)
      WIN_SCHED + REG_CMD_CFG: staged_cfg = data;
      WIN_SCHED + REG_CMD_BLOCK_LO: staged_block[31:0] = data;
      WIN_SCHED + REG_CMD_BLOCK_HI: staged_block[39:32] = data[7:0];
      WIN_SCHED + REG_CORE_KHZ: core_khz = int'(data);
      WIN_MTM + REG_MTM_COH: foreach (coherent_ms[p]) coherent_ms[p] = int'(data[4*p+:4]);
      WIN_MEAS + REG_RING_SIZE: ring_size = int'(data);
      default: ;
    endcase
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (addr == WIN_SCHED + REG_BAND_KHZ0 + 16'(4 * b)) band_khz[b] = int'(data);
      if (addr == WIN_MEAS + REG_TIC_PERIOD + 16'(b) * MEAS_BAND_STRIDE) tic_period[b] = data;
      if (addr == WIN_MEAS + REG_TIC_BASE_LO + 16'(b) * MEAS_BAND_STRIDE) tic_base[b][31:0] = data;
      if (addr == WIN_MEAS + REG_TIC_BASE_HI + 16'(b) * MEAS_BAND_STRIDE)
        tic_base[b][47:32] = data[15:0];
      if (addr == WIN_MEAS + REG_TIC_CTRL + 16'(b) * MEAS_BAND_STRIDE) tic_enable[b] = data[0];
    end
  endfunction

  function void on_read(bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    int band;
    if (resp != 2'b00) return;
    if (in_band_window(addr, WIN_INPUT, INPUT_BAND_STRIDE, REG_IN_INDEX_LO, band))
      writer_seen[band] = longint'(data) / BLOCK_SAMPLES;
    if (in_band_window(addr, WIN_INPUT, INPUT_BAND_STRIDE, REG_IN_STATUS, band)) begin
      if (data[0]) input_fifo.sample(0);
      if (data[15:8] != 0) input_fifo.sample(4);
    end
    if (in_band_window(addr, WIN_INPUT, INPUT_BAND_STRIDE, REG_IN_DROPPED, band)) begin
      if (data == 1) input_fifo.sample(1);
      else if (data > 1) input_fifo.sample(2);
      // A report carries at most 65,535 drops, so a rise of exactly that between two reads
      // is taken as a saturated report
      if (data - input_dropped[band] == 65535) input_fifo.sample(3);
      input_dropped[band] = data;
    end
    if (in_band_window(addr, WIN_MEAS, MEAS_BAND_STRIDE, REG_TIC_COUNT, band))
      tic_count[band] = data;
    if (in_band_window(addr, WIN_CAL, CAL_BAND_STRIDE, REG_CAL_STATUS, band))
      cal_status.sample(int'(data[2:0]), int'(data[7:4]), int'(data[11:8]), data[3]);
    if (addr >= WIN_MTM + REG_MTM_CH0 && addr < WIN_MTM + REG_MTM_CH0 + 16'(4 * NUM_CHANNELS))
      on_meander_channel(int'(addr - WIN_MTM - REG_MTM_CH0) / 4, data);

    case (addr)
      REG_IRQ_STATUS: begin
        for (int k = 0; k < NUM_IRQ; k++) if (data[k]) interrupt.sample(k);
        if (data[IRQ_REC_THRESHOLD]) record_path.sample(4);
      end
      REG_REFUSAL: on_refusal(data);
      WIN_SCHED + REG_CMD_RESULT: on_result(data);
      WIN_SCHED + REG_LOAD_KHZ: on_load(longint'(data));
      WIN_MEAS + REG_REC_STATUS: begin
        writer_stopped = data[0];
        if (data[0] && data[3:2] == 2'b10) record_path.sample(5);
        if (data[0] && data[3:2] == 2'b11) record_path.sample(6);
      end
      WIN_MEAS + REG_REC_DROPPED: begin
        if (data > dropped_before) record_path.sample(writer_stopped ? 1 : 0);
        dropped_before = data;
      end
      WIN_ACQ + REG_ACQ_STATUS:
      acq_status.sample(int'(data[1:0]), int'(data[6:4]), int'(data[9:8]),
                        int'(data[13:12]), data[2]);
      WIN_MTM + REG_MTM_FIFO: if (data != 0) meander.sample(5);
      WIN_MTM + REG_MTM_FIFO_STATUS: begin
        if (data[8:0] >= 256) meander.sample(6);
        if (data[16]) meander.sample(7);
      end
      default: ;
    endcase
  endfunction

  function void on_meander_channel(int ch, bit [31:0] data);
    if (data[0] && !sync_seen[ch]) window_switch.sample(coherent_ms[channel_profile[ch]]);
    if (data[0]) meander.sample(0);
    if (data[1]) meander.sample(1);
    if (lock_seen[ch] && !data[1] && data[0]) meander.sample(2);
    if (data[2]) meander.sample(3);
    if (data[3]) meander.sample(4);
    sync_seen[ch] = data[0];
    lock_seen[ch] = data[1];
  endfunction

  function void on_refusal(bit [31:0] data);
    bit [15:0] addr;
    addr = data[31:16];
    refusal.sample(int'(data[3:0]), window_of(addr));
    if (data[3:0] == CMD_CONFIG_REJECTED && addr == WIN_SCHED + REG_CORE_KHZ)
      admission.sample(3);
    else if (data[3:0] == CMD_CONFIG_REJECTED && window_of(addr) == 4) admission.sample(2);
    if (data[3:0] == CMD_BUSY && window_of(addr) == 2) bias_commit.sample(2);
  endfunction

  // Admitted load after an accepted start: one more channel of that band would be refused
  function void on_load(longint load);
    int band;
    if (cmd_word[3:0] != OP_START) return;
    band = channel_band[cmd_word[13:8] % NUM_CHANNELS];
    if (10 * (load + band_khz[band]) > 9 * longint'(NUM_LANES) * core_khz && load > 0)
      admission.sample(1);
  endfunction

  function void on_result(bit [31:0] data);
    int op;
    int ch;
    int code;
    int band;
    longint delta;
    if (!cmd_waiting) return;
    cmd_waiting = 0;
    op = int'(data[7:4]);
    ch = int'(data[13:8]);
    code = int'(data[3:0]);
    band = (op == OP_START) ? int'(staged_cfg[0]) : channel_band[ch%NUM_CHANNELS];
    if (band >= NUM_BANDS) band = 0;
    delta = longint'(staged_block) - longint'(writer_seen[band]);
    case (op)
      OP_START: start_result.sample(code);
      OP_STOP: stop_result.sample(code);
      OP_UPDATE: update_result.sample(code);
      default: ;
    endcase
    if (code == CMD_OK || code == CMD_START_LATE || code == CMD_STOP_LATE ||
        code == CMD_UPDATE_LATE)
      command_block.sample(op, int'(delta), code == CMD_OK);
    if (op == OP_START && code == CMD_CONFIG_REJECTED) admission.sample(0);
    if (ch >= NUM_CHANNELS) return;
    if (op == OP_START && code == CMD_BUSY) busy_seen[ch] = 1;
    if (op == OP_START && code == CMD_OK) begin
      if (busy_seen[ch]) channel_events.sample(0);
      busy_seen[ch] = 0;
      channel_band[ch] = int'(staged_cfg[0]);
      channel_profile[ch] = int'(staged_cfg[9:8]);
      sync_seen[ch] = 0;
      lock_seen[ch] = 0;
      update_open[ch] = 0;
    end
    if (op == OP_UPDATE && code == CMD_OK) begin
      update_block[ch] = staged_block;
      update_open[ch] = 1;
    end
    if (op == OP_STOP && code == CMD_OK) stop_near_tic(band, staged_block);
  endfunction

  // TIC sample in the block before, at or after the stop block
  function void stop_near_tic(int band, longint unsigned block);
    longint unsigned first;
    longint unsigned tic;
    if (!tic_enable[band] || tic_period[band] == 0) return;
    first = (block > 0) ? (block - 1) * BLOCK_SAMPLES : 0;
    if (first <= tic_base[band]) tic = tic_base[band];
    else tic = tic_base[band] + (first - tic_base[band] + tic_period[band] - 1) / tic_period[band] *
        tic_period[band];
    if (tic / BLOCK_SAMPLES + 1 == block) channel_events.sample(1);
    else if (tic / BLOCK_SAMPLES == block) channel_events.sample(2);
    else if (tic / BLOCK_SAMPLES == block + 1) channel_events.sample(3);
  endfunction

  function bit on_tic(int band, longint unsigned sample);
    if (!tic_enable[band] || tic_period[band] == 0 || sample < tic_base[band]) return 0;
    return (sample - tic_base[band]) % tic_period[band] == 0;
  endfunction

  // A record taken from the ring, and whether it ran across the ring's end
  function void on_record(jsh_record rec, bit wrapped);
    int rtype;
    int band;
    int ch;
    longint unsigned sample;
    rtype = int'(rec.words[0][63:56]);
    band = int'(rec.words[0][40]);
    ch = int'(rec.words[0][55:48]);
    record.sample(rtype, band, -1);
    if (wrapped) record_path.sample(3);
    if (rec.words[0][39:32] != 0) record.sample(rtype, band, 17);
    if (rtype == REC_STATUS && rec.words.size() > 1) begin
      if (rec.words[0][42]) record.sample(rtype, band, 0);
      else record.sample(rtype, band, int'(rec.words[1][63:60]));
    end
    if (rtype == REC_DUMP && rec.words.size() > 2) begin
      sample = rec.words[2][47:0];
      if (rec.words[0][41]) record.sample(rtype, band, 16);
      if (on_tic(band, sample)) record.sample(rtype, band, 18);
      if (ch < NUM_CHANNELS && update_open[ch] && sample / BLOCK_SAMPLES == update_block[ch])
        record.sample(rtype, band, 19);
    end
  endfunction

  function void on_ring_fill(int fill);
    if (ring_size > 0 && fill >= ring_size - 128) record_path.sample(2);
  endfunction

  // A write burst with its response, and the data of an acquisition result record
  function void on_write_burst(int id, int resp, bit [63:0] data[$]);
    bit same_row;
    bit adjacent;
    int count;
    int code_distance;
    axi_write.sample(id, resp, 0);
    if (id != AXI_ID_ACQ_RESULT || data.size() != 8) return;
    count = int'(data[1][50:48]);
    same_row = 0;
    adjacent = 0;
    for (int a = 0; a < count && a < 4; a++) begin
      for (int b = a + 1; b < count && b < 4; b++) begin
        code_distance = int'(data[2*a][42:32]) - int'(data[2*b][42:32]);
        if (code_distance < 0) code_distance = -code_distance;
        if (code_distance > 1024) code_distance = 2048 - code_distance;
        if (data[2*a][63:48] == data[2*b][63:48]) same_row = 1;
        else if (($signed(data[2*a][63:48]) - $signed(data[2*b][63:48]) == 1 ||
                  $signed(data[2*b][63:48]) - $signed(data[2*a][63:48]) == 1) && code_distance > 4)
          adjacent = 1;
      end
    end
    acq_result.sample(count, same_row, adjacent);
  endfunction

  function void on_aw_stall();
    axi_write.sample(AXI_ID_RECORD, 0, 1);
  endfunction

  // Resets seen at the ports, and what is offered in the first cycle after each
  task watch(virtual jsh_core_if core_vif, virtual jsh_axil_if axil_vif,
             virtual jsh_adc_if adc_vif[NUM_BANDS]);
    fork
      watch_core(core_vif, axil_vif);
    join_none
    foreach (adc_vif[b]) begin
      fork
        automatic int band = b;
        begin
          watch_adc(band, adc_vif[band]);
        end
      join_none
    end
  endtask

  task watch_core(virtual jsh_core_if core_vif, virtual jsh_axil_if axil_vif);
    bit was_low;
    bit started;
    was_low = 1;
    started = 0;
    forever begin
      @(posedge core_vif.clk);
      if (core_vif.rst_n === 1'b0 && !was_low && started) reset_in_traffic.sample(0);
      if (core_vif.rst_n === 1'b1 && was_low && started &&
          (axil_vif.arvalid === 1'b1 || axil_vif.awvalid === 1'b1))
        reset_in_traffic.sample(3);
      if (core_vif.rst_n === 1'b1) started = 1;
      was_low = (core_vif.rst_n !== 1'b1);
    end
  endtask

  task watch_adc(int band, virtual jsh_adc_if vif);
    bit was_low;
    bit traffic;
    was_low = 1;
    traffic = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b0 && !was_low && traffic) reset_in_traffic.sample(1 + band);
      if (vif.rst_n === 1'b1 && was_low && traffic && vif.valid === 1'b1)
        reset_in_traffic.sample(4 + band);
      if (vif.valid === 1'b1 && vif.rst_n === 1'b1) traffic = 1;
      was_low = (vif.rst_n !== 1'b1);
    end
  endtask
endclass
