// Reference model fed with the samples that entered the design and the register accesses

class jsh_ref_model;
  jsh_band_model bands[NUM_BANDS];
  jsh_channel_model channels[NUM_CHANNELS];

  bit [31:0] meas_ctrl = 0;
  bit [31:0] ring_size = 0;
  bit [3:0] update_delay = 2;
  jsh_loop_regs loop_regs;
  jsh_mtm_model mtm;

  // Command staging registers
  bit [31:0] cmd_cfg = 0;
  bit [31:0] cmd_block_lo = 0;
  bit [31:0] cmd_block_hi = 0;
  bit [31:0] cmd_doppler = 0;
  bit [31:0] cmd_code_corr = 0;
  bit [31:0] cmd_code_chip = 0;
  bit [31:0] cmd_code_frac = 0;
  bit [31:0] cmd_carr_frac = 0;

  // A command waits here until its result is read
  bit cmd_waiting = 0;
  bit [31:0] cmd_word;
  bit [31:0] cmd_snapshot[8];

  int commands_applied = 0;
  localparam int RING_SIZE_MIN = 128;

  // Blocks kept behind the writer while the design may stop channels on its own, because
  // such a stop can land on any of the 15 blocks below the writer and the model cannot go back
  longint unsigned lag_blocks = 0;

  function new();
    jsh_math::init();
    loop_regs = new();
    mtm = new();
    foreach (bands[b]) bands[b] = new(b);
    foreach (channels[c]) begin
      channels[c] = new(c, bands[0]);
      channels[c].loop_regs = loop_regs;
      channels[c].mtm = mtm;
    end
  endfunction

  function void add_sample(int band, bit [ADC_W-1:0] raw_i, bit [ADC_W-1:0] raw_q);
    bands[band].add_sample(raw_i, raw_q);
  endfunction

  // Channels run only over blocks that the writer has certainly passed, so that a later
  // host update can still replace a pending one at or above the writer block
  function void advance();
    longint unsigned limit;
    longint unsigned block;
    foreach (channels[c]) begin
      if (!channels[c].running) continue;
      block = channels[c].band_model.index_seen / BLOCK_SAMPLES;
      limit = (block > lag_blocks) ? (block - lag_blocks) * BLOCK_SAMPLES : 0;
      channels[c].run_to(limit);
    end
  endfunction

  function void set_record_switches();
    foreach (channels[c]) begin
      channels[c].writer_enabled = meas_ctrl[0];
      channels[c].dump_records   = meas_ctrl[0] && meas_ctrl[1];
      channels[c].status_records = meas_ctrl[0] && meas_ctrl[2];
    end
  endfunction

  function void reg_write(bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    int band;
    bit [15:0] offset;
    int index;

    // Refused and erroneous writes change nothing, except that a command is judged
    if (addr == WIN_SCHED + REG_CMD) begin
      cmd_waiting = 1;
      cmd_word = data;
      cmd_snapshot = '{
          cmd_cfg,
          cmd_block_lo,
          cmd_block_hi,
          cmd_doppler,
          cmd_code_corr,
          cmd_code_chip,
          cmd_code_frac,
          cmd_carr_frac
      };
      return;
    end
    if (addr >= WIN_INPUT && addr < WIN_INPUT + NUM_BANDS * INPUT_BAND_STRIDE &&
        (addr - WIN_INPUT) % INPUT_BAND_STRIDE == REG_NOTCH_COMMIT) begin
      notch_commit(int'((addr - WIN_INPUT) / INPUT_BAND_STRIDE), resp);
      return;
    end
    if (addr >= WIN_INPUT && addr < WIN_INPUT + NUM_BANDS * INPUT_BAND_STRIDE &&
        (addr - WIN_INPUT) % INPUT_BAND_STRIDE == REG_IN_CTRL) begin
      band = int'((addr - WIN_INPUT) / INPUT_BAND_STRIDE);
      if (bands[band].blanker.width_rejected(int'(data[1:0]) + 1) != (resp != 2'b00))
        jsh_check::fail($sformatf("band %0d: IN_CTRL write of 0x%0h answered %0d", band, data, resp));
      width_results.push_back((resp != 2'b00) ? 1 : 0);
    end
    if (addr >= WIN_MEAS && addr < WIN_MTM) meas_judge(addr - WIN_MEAS, data, resp);
    if (resp != 2'b00) return;

    if (addr >= WIN_INPUT && addr < WIN_INPUT + NUM_BANDS * INPUT_BAND_STRIDE) begin
      band   = int'((addr - WIN_INPUT) / INPUT_BAND_STRIDE);
      offset = (addr - WIN_INPUT) % INPUT_BAND_STRIDE;
      if (offset == REG_IN_CTRL) begin
        bands[band].width = int'(data[1:0]) + 1;
        bands[band].encoding = int'(data[3:2]);
      end else begin
        bands[band].notch_write(offset, data);
      end
    end else if (addr >= WIN_NCO && addr < WIN_NCO + NUM_BANDS * NCO_BAND_STRIDE) begin
      band   = int'((addr - WIN_NCO) / NCO_BAND_STRIDE);
      offset = (addr - WIN_NCO) % NCO_BAND_STRIDE;
      index  = int'(offset[5:2]);
      case (offset)
        REG_NCO_BASE: bands[band].nco_base = data;
        REG_NCO_SPACING: bands[band].nco_spacing = data;
        REG_NCO_FIRST_SLOT: bands[band].first_slot = data[4:0];
        REG_NCO_CHIP_RATE: bands[band].chip_rate = data;
        REG_NCO_COMMIT: bands[band].commit(longint'(data));
        default: begin
          if (index < NUM_SLOTS) begin
            if (offset[8:6] == 3'd1) bands[band].ratio[index] = data;
            if (offset[8:6] == 3'd2) bands[band].staged_code_bias[index] = data[15:0];
            if (offset[8:6] == 3'd3) bands[band].staged_carr_bias[index] = data[15:0];
          end
        end
      endcase
    end else if (addr >= WIN_SCHED && addr < WIN_LOOP) begin
      case (addr - WIN_SCHED)
        REG_CMD_CFG: cmd_cfg = data;
        REG_CMD_BLOCK_LO: cmd_block_lo = data;
        REG_CMD_BLOCK_HI: cmd_block_hi = data;
        REG_CMD_DOPPLER: cmd_doppler = data;
        REG_CMD_CODE_CORR: cmd_code_corr = data;
        REG_CMD_CODE_CHIP: cmd_code_chip = data;
        REG_CMD_CODE_FRAC: cmd_code_frac = data;
        REG_CMD_CARR_FRAC: cmd_carr_frac = data;
        REG_UPDATE_DELAY: begin
          update_delay = data[3:0];
          foreach (channels[c]) channels[c].update_delay = int'(update_delay);
        end
        default: ;
      endcase
    end else if (addr >= WIN_LOOP && addr < WIN_MEAS) begin
      offset = addr - WIN_LOOP;
      if (offset < 16'h0100) begin
        if (offset[5:2] < 9) loop_regs.profiles[offset[7:6]].gains[offset[5:2]] = data;
      end else begin
        case (offset)
          REG_LOOP_CN0_LOST: loop_regs.cn0_lost = data;
          REG_LOOP_LOST_MS: loop_regs.lost_ms = data;
          REG_LOOP_PLOCK: loop_regs.plock = data;
          16'h0110: loop_regs.flock = data;
          default: ;
        endcase
      end
    end else if (addr >= WIN_MTM && addr < WIN_ACQ) begin
      jsh_mtm_window::apply(mtm, addr - WIN_MTM, data);
    end else if (addr >= WIN_CAL && addr < WIN_CHAN) begin
      cal_write(addr, data);
    end else if (addr >= WIN_MEAS && addr < WIN_MTM) begin
      offset = addr - WIN_MEAS;
      if (offset == REG_MEAS_CTRL) begin
        meas_ctrl = data;
        set_record_switches();
      end else if (offset == REG_RING_SIZE) begin
        ring_size = data & ~32'h3F;
      end else if (offset >= REG_TIC_PERIOD && offset < REG_TIC_PERIOD + NUM_BANDS * MEAS_BAND_STRIDE)
      begin
        band = int'((offset - REG_TIC_PERIOD) / MEAS_BAND_STRIDE);
        case ((offset - REG_TIC_PERIOD) % MEAS_BAND_STRIDE)
          0: bands[band].tic_period = data;
          4: bands[band].tic_base[31:0] = data;
          8: bands[band].tic_base[47:32] = data[15:0];
          16: bands[band].tic_ctrl_write(data[0]);
          default: ;
        endcase
      end
    end
  endfunction

  // Refusals of the measurement window that the model can judge. The writer needs room for
  // an 8-word record and the free word, so a smaller ring is refused where it would take
  // effect: at the RING_SIZE write or at the enable, and the enable at the latest.
  function void meas_judge(bit [15:0] offset, bit [31:0] data, bit [1:0] resp);
    int band;
    int result;
    if (offset == REG_MEAS_CTRL && data[0] && !meas_ctrl[0] && ring_size < RING_SIZE_MIN &&
        resp == 2'b00)
      jsh_check::fail($sformatf("writer enabled on a ring of %0d bytes", ring_size));
    if (offset < REG_TIC_PERIOD || offset >= REG_TIC_PERIOD + NUM_BANDS * MEAS_BAND_STRIDE) return;
    band = int'((offset - REG_TIC_PERIOD) / MEAS_BAND_STRIDE);
    if ((offset - REG_TIC_PERIOD) % MEAS_BAND_STRIDE != REG_TIC_CTRL - REG_TIC_PERIOD) return;
    result = bands[band].tic_ctrl_judge(data[0]);
    if (result >= 0 && (result == 0) != (resp == 2'b00))
      jsh_check::fail($sformatf("band %0d: TIC_CTRL = %0d with base %0d answered %0d, the model has result %0d",
                                band, data, bands[band].tic_base, resp, result));
  endfunction

  function void tic_count_read(bit [15:0] offset, bit [31:0] data);
    int band;
    if (offset < REG_TIC_PERIOD || offset >= REG_TIC_PERIOD + NUM_BANDS * MEAS_BAND_STRIDE) return;
    band = int'((offset - REG_TIC_PERIOD) / MEAS_BAND_STRIDE);
    if ((offset - REG_TIC_PERIOD) % MEAS_BAND_STRIDE == REG_TIC_COUNT - REG_TIC_PERIOD)
      bands[band].tic_count_read(longint'(data));
  endfunction

  // The model judges a notch commit on its own and checks the answer against it
  int notch_results[$];
  // IN_CTRL answers: 0 accepted, 1 CONFIG_REJECTED
  int width_results[$];

  function void notch_commit(int band, bit [1:0] resp);
    int result;
    result = bands[band].notch_judge();
    notch_results.push_back(result);
    if (result < 0) begin
      jsh_check::fail($sformatf("band %0d: notch commit at %0d too close to the sample index to judge",
                                band, bands[band].notch.at));
    end else if ((result == 0) != (resp == 2'b00)) begin
      jsh_check::fail($sformatf("band %0d: notch commit at %0d answered %0d, the model has result %0d",
                                band, bands[band].notch.at, resp, result));
    end
  endfunction

  function void reg_read(bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    int band;
    if (resp != 2'b00) return;
    if (addr >= WIN_INPUT && addr < WIN_INPUT + NUM_BANDS * INPUT_BAND_STRIDE &&
        (addr - WIN_INPUT) % INPUT_BAND_STRIDE == REG_IN_INDEX_LO) begin
      band = int'((addr - WIN_INPUT) / INPUT_BAND_STRIDE);
      // Index bits above 31 only matter after 2^32 samples, which no test reaches
      if (longint'(data) > bands[band].index_seen) bands[band].index_seen = longint'(data);
    end
    if (addr >= WIN_MEAS && addr < WIN_MTM) tic_count_read(addr - WIN_MEAS, data);
    if (addr == WIN_SCHED + REG_CMD_RESULT && cmd_waiting) begin
      cmd_waiting = 0;
      judge(data);
    end
  endfunction

  // Apply a command whose result has been read
  function void judge(bit [31:0] result);
    int op;
    int ch;
    int code;
    op   = int'(cmd_word[3:0]);
    ch   = int'(cmd_word[13:8]);
    code = int'(result[3:0]);
    jsh_check::expect_equal(result[7:4], op, "CMD_RESULT op");
    jsh_check::expect_equal(result[13:8], ch, "CMD_RESULT channel");
    if (ch >= NUM_CHANNELS) return;
    if (code == CMD_OK) begin
      case (op)
        OP_START:  apply_start(ch);
        OP_STOP:   apply_stop(ch);
        OP_UPDATE: apply_update(ch);
        default:   jsh_check::fail($sformatf("op %0d accepted", op));
      endcase
      commands_applied++;
    end
    jsh_check::expect_equal(result[23:16], channels[ch].gen, $sformatf(
                            "CMD_RESULT generation of channel %0d", ch));
  endfunction

  function void apply_start(int ch);
    jsh_channel_model channel = channels[ch];
    ch_cfg_t cfg;
    int band;
    int slot;
    int mode;
    longint unsigned block;
    bit [31:0] carr_word;
    bit [31:0] code_word;

    band  = int'(cmd_snapshot[0][0]);
    slot  = int'(cmd_snapshot[0][7:4]);
    mode  = int'(cmd_snapshot[0][13:12]);
    block = {cmd_snapshot[2][7:0], cmd_snapshot[1]};
    if (mode == MODE_CAL)
      jsh_check::fail($sformatf("channel %0d started for calibration, which the model lacks", ch));

    // The previous run must have ended before a start is accepted
    if (channel.running) begin
      channel.run_to(channel.band_model.count());
      if (channel.running)
        jsh_check::fail($sformatf("channel %0d restarted while the model still runs it", ch));
    end

    channel.band_model = bands[band];
    carr_word = jsh_math::carrier_word(bands[band].slot_carrier(slot), cmd_snapshot[3]);
    code_word = jsh_math::code_word(bands[band].chip_rate, bands[band].ratio[slot], cmd_snapshot[3],
                                    cmd_snapshot[4]);
    channel.start(1'(band), slot, mode, int'(cmd_snapshot[0][9:8]), cmd_snapshot[0][31:16], block,
                  cmd_snapshot[3], cmd_snapshot[4], carr_word, code_word,
                  int'(cmd_snapshot[5][8:0]), cmd_snapshot[6], cmd_snapshot[7]);
  endfunction

  // Calibration window writes that were accepted
  function void cal_write(bit [15:0] addr, bit [31:0] data);
    int band;
    int offset;
    if (addr == jsh_cal_regs::cmd) begin
      band = int'(data[4]);
      if (band < NUM_BANDS && data[1:0] == 2'd1) bands[band].cal.request(bands[band]);
      return;
    end
    offset = int'(addr - WIN_CAL) - int'(jsh_cal_regs::CURVE_C1);
    if (offset >= 0) begin
      band = offset / int'(jsh_cal_regs::CURVE_STRIDE);
      if (band < NUM_BANDS)
        bands[band].cal.curve_write(offset % int'(jsh_cal_regs::CURVE_STRIDE), data);
      return;
    end
    offset = int'(addr - WIN_CAL) - int'(REG_CAL_CHANNELS);
    if (offset < 0) return;
    band = offset / int'(CAL_BAND_STRIDE);
    if (band < NUM_BANDS) bands[band].cal.reg_write(offset % int'(CAL_BAND_STRIDE), data);
  endfunction

  // Markers as the testbench saw them at the ADC; the first of a run starts its first batch
  function void cal_marker(int band, longint unsigned index, bit last);
    jsh_cal_run run = bands[band].cal;
    if (last) begin
      run.on_last_marker(index);
      return;
    end
    run.on_first_marker(index);
    if (run.running) cal_start_batch(band);
  endfunction

  // Batch starts at the block of the newest planned batch
  function void cal_start_batch(int band);
    jsh_cal_run run = bands[band].cal;
    jsh_cal_start start = run.starts[$];
    jsh_channel_model channel;
    int slot;
    for (int m = 0; m < run.batch_size; m++) begin
      slot = run.batch_first + m;
      channel = channels[run.base+m];
      if (channel.running) begin
        channel.run_to(channel.band_model.count());
        if (channel.running)
          jsh_check::fail($sformatf("calibration start on channel %0d, which the model still runs",
                                    run.base + m));
      end
      channel.band_model = bands[band];
      // Doppler is the slot's carrier offset, and the code runs at the chip rate without aiding
      channel.start(1'(band), slot, MODE_CAL, 0, run.half_spacing, start.block,
                    run.setup.offsets[slot], 0, run.setup.carr_words[slot], run.setup.chip_rate,
                    start.slot_chip[slot], start.slot_frac[slot], start.carr_frac[slot]);
      channel.cal_window = run.windows[slot];
    end
  endfunction

  // The next batch, once the sequencer has started it
  function void cal_next_batch(int band);
    bands[band].cal.plan_batch(bands[band].cal.batch + 1);
    cal_start_batch(band);
  endfunction

  // The commit that the sequencer made, with the tables of the model's solve
  function void cal_commit(int band, longint unsigned tic);
    jsh_cal_run run = bands[band].cal;
    bands[band].staged_code_bias = run.code_bias;
    bands[band].staged_carr_bias = run.carr_bias;
    bands[band].commit(tic);
    run.committed = 1;
  endfunction

  function void apply_stop(int ch);
    channels[ch].stop_at({cmd_snapshot[2][7:0], cmd_snapshot[1]});
  endfunction

  function void apply_update(int ch);
    jsh_channel_model channel = channels[ch];
    jsh_band_model band = channel.band_model;
    longint unsigned block;
    longint unsigned writer_low;
    longint unsigned writer_high;
    bit [31:0] carr_word;
    bit [31:0] code_word;

    block = {cmd_snapshot[2][7:0], cmd_snapshot[1]};
    writer_low = band.index_seen / BLOCK_SAMPLES;
    writer_high = band.count() / BLOCK_SAMPLES;
    foreach (channel.pending[k]) begin
      if (channel.pending[k].from_sample / BLOCK_SAMPLES >= writer_low &&
          channel.pending[k].from_sample / BLOCK_SAMPLES < writer_high)
        jsh_check::fail($sformatf(
                        "channel %0d: whether the update of block %0d is replaced depends on timing",
                        ch,
                        channel.pending[k].from_sample / BLOCK_SAMPLES
                        ));
    end
    channel.replace_pending(writer_high * BLOCK_SAMPLES);
    carr_word = jsh_math::carrier_word(band.slot_carrier(channel.slot), cmd_snapshot[3]);
    code_word = jsh_math::code_word(band.chip_rate, band.ratio[channel.slot], cmd_snapshot[3],
                                    cmd_snapshot[4]);
    channel.update_at(block, carr_word, code_word);
  endfunction
endclass
