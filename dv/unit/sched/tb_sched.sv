// Lane scheduler unit testbench
module tb_sched;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int NUM_CH = NUM_CHANNELS;
  localparam int NUM_LN = NUM_LANES;
  localparam int NUM_BD = NUM_BANDS;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int DELAY_BLOCKS = 2;

  logic clk;
  logic rst_n;

  // DUT ports
  jsh_reg_if reg_bus (.clk(clk));
  block_t writer_block[NUM_BD];
  logic input_lost[NUM_BD];
  logic disp_valid[NUM_LN];
  dispatch_t disp[NUM_LN];
  logic disp_ready[NUM_LN];
  logic wb_valid[NUM_LN];
  writeback_t wb[NUM_LN];
  logic wb_ready[NUM_LN];
  logic ev_valid;
  event_t ev;
  logic ev_ready;
  logic wreq_valid;
  word_req_t wreq;
  logic wreq_ready;
  logic wrsp_valid;
  word_rsp_t wrsp;
  logic released_valid;
  ch_t released_ch;
  logic band_active[NUM_BD];
  logic slot_in_use[NUM_BD][NUM_SLOTS];
  logic profile_in_use[NUM_PROFILES];
  logic [UPDATE_DELAY_W-1:0] update_delay;
  logic irq_cmd_refused;
  logic irq_error_stop;

  jsh_lane_sched dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_reg_req        (reg_bus.req),
      .o_reg_rsp        (reg_bus.rsp),
      .i_writer_block   (writer_block),
      .i_input_lost     (input_lost),
      .o_disp_valid     (disp_valid),
      .o_disp           (disp),
      .i_disp_ready     (disp_ready),
      .i_wb_valid       (wb_valid),
      .i_wb             (wb),
      .o_wb_ready       (wb_ready),
      .o_ev_valid       (ev_valid),
      .o_ev             (ev),
      .i_ev_ready       (ev_ready),
      .o_wreq_valid     (wreq_valid),
      .o_wreq           (wreq),
      .i_wreq_ready     (wreq_ready),
      .i_wrsp_valid     (wrsp_valid),
      .i_wrsp           (wrsp),
      .i_released_valid (released_valid),
      .i_released_ch    (released_ch),
      .i_cal_cmd_valid  (1'b0),
      .i_cal_cmd        ('0),
      .o_cal_cmd_done   (),
      .o_cal_cmd_result (),
      .i_cal_query_valid(1'b0),
      .i_cal_query      ('0),
      .o_cal_query_done (),
      .o_cal_query_idle (),
      .o_cal_query_admit(),
      .o_band_active    (band_active),
      .o_slot_in_use    (slot_in_use),
      .o_profile_in_use (profile_in_use),
      .o_update_delay   (update_delay),
      .o_irq_cmd_refused(irq_cmd_refused),
      .o_irq_error_stop (irq_error_stop)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(input string text);
    errors++;
    $error("t=%0d %s", cycle, text);
  endfunction

  // Knobs of the environment models
  int writer_period = 400;
  bit writer_frozen = 0;
  int lane_min_cycles = 10;
  int lane_max_cycles = 40;
  int disp_ready_pct = 90;
  int ev_ready_pct = 80;
  int wreq_ready_pct = 70;
  int abandon_permille = 0;
  int lost_permille = 0;
  int dump_every = 5;
  int gate_delay = DELAY_BLOCKS;
  int loop_delay_max = 150;
  int release_min = 3;
  int release_max = 200;
  bit release_held = 0;
  bit loop_mute[NUM_CH];

  // Reference state of each channel, written from the interface rules
  typedef struct {
    bit running;
    bit stop_seen;
    gen_t gen;
    ch_mode_e mode;
    logic [BAND_W-1:0] band;
    block_t next;
    bit on_lane;
    longint unsigned blocks_run;
    nco_words_t words;
    bit pend_valid;
    block_t pend_apply;
    nco_words_t pend_words;
    bit pend_stop;
    bit gate_armed;
    block_t gate_block;
    bit host_stop_valid;
    block_t host_stop_block;
    bit loop_inflight;
  } ref_ch_t;

  ref_ch_t ref_ch[NUM_CH];

  function automatic ref_ch_t blank_ref();
    ref_ch_t value;
    value.running = 0;
    value.stop_seen = 0;
    value.gen = '0;
    value.mode = MODE_CLOSED;
    value.band = '0;
    value.next = '0;
    value.on_lane = 0;
    value.blocks_run = 0;
    value.words = '0;
    value.pend_valid = 0;
    value.pend_apply = '0;
    value.pend_words = '0;
    value.pend_stop = 0;
    value.gate_armed = 0;
    value.gate_block = '0;
    value.host_stop_valid = 0;
    value.host_stop_block = '0;
    value.loop_inflight = 0;
    return value;
  endfunction

  // Environment state
  typedef struct {
    ch_t ch;
    block_t block;
    ch_ctx_t ctx;
    int cycles_left;
    bit presented;
  } lane_job_t;

  // Command in flight, known to the reference before its result is read
  typedef struct {
    bit valid;
    cmd_op_e op;
    int ch;
    block_t block;
    ch_cfg_t cfg;
    nco_words_t words;
    bit event_seen;
  } cmd_record_t;

  cmd_record_t cmd_record;

  lane_job_t lane_queue[NUM_LN][$];
  bit disp_seen[NUM_LN];

  typedef struct {
    word_rsp_t rsp;
    longint unsigned due;
  } rsp_item_t;

  rsp_item_t rsp_queue[$];

  typedef struct {
    ch_t ch;
    longint unsigned due;
  } release_item_t;

  release_item_t release_queue[$];
  release_item_t held_releases[$];

  int starts_seen = 0;
  int stops_seen = 0;
  int dispatches_seen = 0;
  int overrun_stops = 0;

  function automatic nco_words_t start_words(input logic [FREQ_W-1:0] doppler,
                                             input logic [FREQ_W-1:0] code_corr);
    nco_words_t words;
    words.carr_word = doppler ^ 32'h5a5a_0000;
    words.code_word = code_corr + 32'h0123_4567;
    return words;
  endfunction

  function automatic void reset_models();
    for (int channel = 0; channel < NUM_CH; channel++) begin
      ref_ch[channel] = blank_ref();
      ref_ch[channel].words = '0;
      ref_ch[channel].pend_words = '0;
    end
    for (int lane = 0; lane < NUM_LN; lane++) begin
      lane_queue[lane].delete();
      disp_seen[lane] = 0;
    end
    rsp_queue.delete();
    release_queue.delete();
    held_releases.delete();
  endfunction

  // Dispatch presented: block order, gate, words and context round trip
  function automatic void check_dispatch(input dispatch_t item);
    int channel;
    channel = int'(item.ch);
    dispatches_seen++;
    if (!ref_ch[channel].running)
      fail($sformatf("dispatch of channel %0d that is not running", channel));
    if (ref_ch[channel].on_lane) fail($sformatf("channel %0d dispatched twice", channel));
    if (item.block != ref_ch[channel].next)
      fail($sformatf(
           "channel %0d block %0d dispatched, expected %0d",
           channel,
           item.block,
           ref_ch[channel].next
           ));
    if (item.block >= writer_block[ref_ch[channel].band])
      fail($sformatf("channel %0d block %0d not below the writer", channel, item.block));
    if (ref_ch[channel].gate_armed && item.block >= ref_ch[channel].gate_block)
      fail($sformatf(
           "channel %0d ran block %0d past its closed gate %0d",
           channel,
           item.block,
           ref_ch[channel].gate_block
           ));
    if (ref_ch[channel].pend_valid && ref_ch[channel].pend_stop &&
        item.block >= ref_ch[channel].pend_apply)
      fail($sformatf("channel %0d ran block %0d at or past its LOST stop", channel, item.block));
    if (ref_ch[channel].host_stop_valid && item.block >= ref_ch[channel].host_stop_block)
      fail($sformatf("channel %0d ran block %0d at or past its stop block", channel, item.block));
    if (ref_ch[channel].pend_valid && !ref_ch[channel].pend_stop &&
        ref_ch[channel].pend_apply <= item.block) begin
      ref_ch[channel].words = ref_ch[channel].pend_words;
      ref_ch[channel].pend_valid = 0;
    end
    if (item.ctx.words != ref_ch[channel].words)
      fail($sformatf(
           "channel %0d block %0d words %h, expected %h",
           channel,
           item.block,
           item.ctx.words,
           ref_ch[channel].words
           ));
    if (item.ctx.gen != ref_ch[channel].gen)
      fail($sformatf(
           "channel %0d context generation %0d, expected %0d",
           channel,
           item.ctx.gen,
           ref_ch[channel].gen
           ));
    if (longint'(item.ctx.acc.e_i) != longint'(ref_ch[channel].blocks_run % (1 << (ACC_W - 1))))
      fail($sformatf(
           "channel %0d context lost: block count %0d, expected %0d",
           channel,
           item.ctx.acc.e_i,
           ref_ch[channel].blocks_run
           ));
    ref_ch[channel].on_lane = 1;
  endfunction

  // Stop event: sample and reason
  function automatic void check_stop(input event_t item);
    int channel;
    channel = int'(item.ch);
    stops_seen++;
    if (!ref_ch[channel].running)
      fail($sformatf("stop of channel %0d that is not running", channel));
    if (ref_ch[channel].on_lane) fail($sformatf("stop of channel %0d while on a lane", channel));
    if (item.gen != ref_ch[channel].gen)
      fail($sformatf("stop of channel %0d with generation %0d", channel, item.gen));
    if (item.sample != {ref_ch[channel].next, 8'h00})
      fail($sformatf(
           "channel %0d stop sample %0d, expected %0d",
           channel,
           item.sample,
           {
             ref_ch[channel].next, 8'h00
           }
           ));
    unique case (item.reason)
      STOP_HOST: begin
        bit stamped;
        block_t stop_block;
        stamped = ref_ch[channel].host_stop_valid;
        stop_block = ref_ch[channel].host_stop_block;
        // A stop can be written before the result of its command is read
        if (cmd_record.valid && cmd_record.op == OP_STOP && cmd_record.ch == channel) begin
          stamped = 1;
          stop_block = cmd_record.block;
          cmd_record.event_seen = 1;
        end
        // A stop block below the start block stops the channel at its start
        if (!stamped || !(ref_ch[channel].next == stop_block ||
                          (ref_ch[channel].blocks_run == 0 && stop_block < ref_ch[channel].next)))
          fail($sformatf(
               "channel %0d host stop at %0d without a stop stamped there",
               channel,
               ref_ch[channel].next
               ));
        if (ref_ch[channel].pend_valid && ref_ch[channel].pend_stop &&
            ref_ch[channel].pend_apply <= ref_ch[channel].next)
          fail($sformatf("channel %0d host stop where LOST must win the tie", channel));
        // The loop update of a closed gate can still carry LOST for this block
        if (ref_ch[channel].gate_armed && ref_ch[channel].gate_block <= ref_ch[channel].next)
          fail($sformatf(
               "channel %0d host stop at %0d before the loop answered its gate at %0d",
               channel,
               ref_ch[channel].next,
               ref_ch[channel].gate_block
               ));
      end
      STOP_LOST: begin
        if (!(ref_ch[channel].pend_valid && ref_ch[channel].pend_stop &&
              ref_ch[channel].pend_apply == ref_ch[channel].next))
          fail($sformatf(
               "channel %0d LOST stop without a LOST update at %0d", channel, ref_ch[channel].next
               ));
      end
      STOP_OVERRUN: begin
        overrun_stops++;
      end
      STOP_INPUT_LOST: ;
      default: fail($sformatf("channel %0d stop with reason %0d", channel, item.reason));
    endcase
    ref_ch[channel].running   = 0;
    ref_ch[channel].stop_seen = 1;
  endfunction

  function automatic void check_start(input event_t item);
    int channel;
    start_payload_t payload;
    channel = int'(item.ch);
    starts_seen++;
    payload = item.payload[$bits(start_payload_t)-1:0];
    if (ref_ch[channel].running) fail($sformatf("start of channel %0d that is running", channel));
    if (!(cmd_record.valid && cmd_record.op == OP_START && cmd_record.ch == channel) ||
        cmd_record.event_seen)
      fail($sformatf("start event of channel %0d without a start command", channel));
    if (item.gen != ref_ch[channel].gen + 1'b1)
      fail($sformatf(
           "start of channel %0d generation %0d, expected %0d",
           channel,
           item.gen,
           ref_ch[channel].gen + 1'b1
           ));
    if (item.sample != {cmd_record.block, 8'h00})
      fail($sformatf("channel %0d start sample %0d", channel, item.sample));
    if (payload.words != cmd_record.words)
      fail($sformatf("channel %0d start words %h", channel, payload.words));
    if (item.band != cmd_record.cfg.band || item.slot != cmd_record.cfg.slot ||
        item.mode != cmd_record.cfg.mode || item.profile != cmd_record.cfg.profile)
      fail($sformatf("channel %0d start event configuration", channel));
    cmd_record.event_seen = 1;
    ref_ch[channel] = blank_ref();
    ref_ch[channel].running = 1;
    ref_ch[channel].gen = item.gen;
    ref_ch[channel].mode = cmd_record.cfg.mode;
    ref_ch[channel].band = cmd_record.cfg.band;
    ref_ch[channel].next = cmd_record.block;
    ref_ch[channel].words = cmd_record.words;
  endfunction

  // Environment: writer, lanes, NCO bank and loop, event sink, releases
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      reset_models();
      for (int band = 0; band < NUM_BD; band++) begin
        input_lost[band] <= 1'b0;
      end
      for (int lane = 0; lane < NUM_LN; lane++) begin
        disp_ready[lane] <= 1'b0;
        wb_valid[lane]   <= 1'b0;
      end
      ev_ready <= 1'b0;
      wreq_ready <= 1'b0;
      wrsp_valid <= 1'b0;
      released_valid <= 1'b0;
    end else begin
      // Writer blocks
      if (!writer_frozen && (cycle % longint'(writer_period)) == 0) begin
        for (int band = 0; band < NUM_BD; band++) begin
          writer_block[band] <= writer_block[band] + 1'b1;
        end
      end

      // Events taken by the chain
      if (ev_valid && ev_ready) begin
        if (ev.kind == EV_START) check_start(ev);
        else if (ev.kind == EV_STOP) begin
          release_item_t item;
          check_stop(ev);
          item.ch  = ev.ch;
          item.due = cycle + longint'($urandom_range(release_min, release_max));
          if (release_held) held_releases.push_back(item);
          else release_queue.push_back(item);
        end else fail("scheduler wrote a dump or latch");
      end
      ev_ready <= ($urandom_range(99) < ev_ready_pct);

      // Releases, one a cycle
      released_valid <= 1'b0;
      if (release_queue.size() > 0 && release_queue[0].due <= cycle) begin
        released_valid <= 1'b1;
        released_ch <= release_queue[0].ch;
        release_queue.pop_front();
      end

      // Word requests from the scheduler
      if (wreq_valid && wreq_ready) begin
        rsp_item_t item;
        item.rsp = '0;
        item.rsp.src = wreq.src;
        item.rsp.ch = wreq.upd.ch;
        item.rsp.gen = wreq.upd.gen;
        item.rsp.words = start_words(wreq.upd.doppler, wreq.upd.code_corr);
        item.rsp.doppler = wreq.upd.doppler;
        item.rsp.apply_block = wreq.upd.apply_block;
        item.due = cycle + longint'($urandom_range(2, 12));
        rsp_queue.push_back(item);
      end
      wreq_ready <= ($urandom_range(99) < wreq_ready_pct);

      // Dispatches
      for (int lane = 0; lane < NUM_LN; lane++) begin
        if (disp_valid[lane] && !disp_seen[lane]) begin
          check_dispatch(disp[lane]);
          disp_seen[lane] = 1;
        end
        if (disp_valid[lane] && disp_ready[lane]) begin
          lane_job_t job;
          job.ch = disp[lane].ch;
          job.block = disp[lane].block;
          job.ctx = disp[lane].ctx;
          job.cycles_left = $urandom_range(lane_min_cycles, lane_max_cycles);
          job.presented = 0;
          lane_queue[lane].push_back(job);
          disp_seen[lane] = 0;
        end
      end

      // Write-backs
      for (int lane = 0; lane < NUM_LN; lane++) begin
        if (wb_valid[lane] && wb_ready[lane]) begin
          int channel;
          channel = int'(wb[lane].ch);
          ref_ch[channel].on_lane = 0;
          if (!wb[lane].abandoned) begin
            ref_ch[channel].next = wb[lane].block + 1'b1;
            ref_ch[channel].blocks_run++;
          end
          if (wb[lane].gate_arm) begin
            rsp_item_t item;
            ref_ch[channel].gate_armed = 1;
            ref_ch[channel].gate_block = wb[lane].gate_block;
            if (!loop_mute[channel]) begin
              item.rsp = '0;
              item.rsp.src = WSRC_LOOP;
              item.rsp.ch = wb[lane].ch;
              item.rsp.gen = wb[lane].ctx.gen;
              item.rsp.words.carr_word = $urandom();
              item.rsp.words.code_word = $urandom();
              item.rsp.apply_block = wb[lane].gate_block;
              item.rsp.stop = $urandom_range(999) < lost_permille;
              item.due = cycle + longint'($urandom_range(3, loop_delay_max));
              rsp_queue.push_back(item);
            end
          end
          lane_queue[lane].pop_front();
        end
      end

      // Lane work; an offered write-back stays until it is taken
      for (int lane = 0; lane < NUM_LN; lane++) begin
        wb_valid[lane] <= 1'b0;
        if (lane_queue[lane].size() > 0) begin
          if (lane_queue[lane][0].cycles_left > 0) begin
            lane_queue[lane][0].cycles_left--;
          end else if (!lane_queue[lane][0].presented) begin
            writeback_t item;
            lane_job_t  job;
            job = lane_queue[lane][0];
            item.ch = job.ch;
            item.block = job.block;
            item.ctx = job.ctx;
            item.ctx.acc.e_i = job.ctx.acc.e_i + 1'b1;
            item.abandoned = $urandom_range(999) < abandon_permille;
            item.gate_arm = job.ctx.cfg.mode == MODE_CLOSED && !item.abandoned &&
                ((job.block % block_t'(dump_every)) == 0);
            item.gate_block = job.block + 1'b1 + block_t'(gate_delay);
            wb_valid[lane] <= 1'b1;
            wb[lane] <= item;
            lane_queue[lane][0].presented = 1;
          end else begin
            wb_valid[lane] <= 1'b1;
          end
        end
        disp_ready[lane] <= lane_queue[lane].size() < 2 && ($urandom_range(99) < disp_ready_pct);
      end

      // Word responses, one a cycle in order
      wrsp_valid <= 1'b0;
      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle) begin
        word_rsp_t item;
        int channel;
        item = rsp_queue[0].rsp;
        rsp_queue.pop_front();
        channel = int'(item.ch);
        wrsp_valid <= 1'b1;
        wrsp <= item;
        if (item.src == WSRC_LOOP || item.src == WSRC_HOST) begin
          if (ref_ch[channel].running && item.gen == ref_ch[channel].gen &&
              (item.src == WSRC_LOOP) == (ref_ch[channel].mode == MODE_CLOSED)) begin
            ref_ch[channel].pend_valid = 1;
            ref_ch[channel].pend_apply = item.apply_block;
            ref_ch[channel].pend_words = item.words;
            ref_ch[channel].pend_stop  = item.stop;
            if (item.src == WSRC_LOOP) ref_ch[channel].gate_armed = 0;
          end
        end
      end
    end
  end

  // Register access from the rising edge, request held until the response pulse
  jsh_reg_driver bus = new(reg_bus);

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] wdata,
                           output reg_rsp_t rsp);
    bus.write(addr, wdata, rsp);
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data);
    reg_rsp_t rsp;
    bus.read(addr, data, rsp);
    if (rsp.error) fail($sformatf("read of %h answered with an error", addr));
  endtask

  task automatic expect_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] wdata,
                              input bit refused, input cmd_result_e code);
    reg_rsp_t rsp;
    reg_write(addr, wdata, rsp);
    if (rsp.refused != refused || (refused && rsp.rdata[3:0] != code) || rsp.error)
      fail($sformatf(
           "write %h of %h: refused %0d code %0d error %0d, expected refused %0d code %0d",
           addr,
           wdata,
           rsp.refused,
           rsp.rdata[3:0],
           rsp.error,
           refused,
           code
           ));
  endtask

  function automatic ch_cfg_t cfg_from_word(input logic [31:0] word);
    ch_cfg_t cfg;
    cfg.band = word[0];
    cfg.slot = word[7:4];
    cfg.profile = word[9:8];
    cfg.mode = ch_mode_e'(word[13:12]);
    cfg.half_spacing = word[31:16];
    return cfg;
  endfunction

  // Result against what the reference knows of the channel
  function automatic void check_result(input cmd_result_e code, input gen_t gen);
    int channel;
    channel = cmd_record.ch;
    if (code == CMD_OK && channel >= NUM_CH) begin
      fail("command accepted on a channel the build lacks");
      return;
    end
    unique case (cmd_record.op)
      OP_START: begin
        if ((code == CMD_OK) != bit'(cmd_record.event_seen))
          fail($sformatf(
               "start of channel %0d: result %0d, start event seen %0d",
               channel,
               code,
               cmd_record.event_seen
               ));
        if (code == CMD_OK && gen != ref_ch[channel].gen)
          fail($sformatf("start of channel %0d reports generation %0d", channel, gen));
      end
      OP_STOP: begin
        if (code == CMD_OK && !cmd_record.event_seen) begin
          if (!ref_ch[channel].running)
            fail($sformatf("stop of idle channel %0d accepted", channel));
          ref_ch[channel].host_stop_valid = 1;
          ref_ch[channel].host_stop_block = cmd_record.block;
        end
      end
      OP_UPDATE: begin
        if (code == CMD_OK && (!ref_ch[channel].running || ref_ch[channel].mode == MODE_CLOSED))
          fail($sformatf("update of channel %0d accepted", channel));
      end
      default: begin
        if (code != CMD_BAD_ARG) fail("unknown operation not refused with BAD_ARG");
      end
    endcase
  endfunction

  function automatic logic [31:0] cfg_word(input int band, input int slot, input int profile,
                                           input ch_mode_e mode, input int half_spacing);
    return {16'(half_spacing), 2'b00, mode, 2'b00, 2'(profile), 4'(slot), 3'b000, 1'(band)};
  endfunction

  // Stage and issue one command; returns the result code
  task automatic command(input cmd_op_e op, input int channel, input block_t block,
                         input logic [31:0] cfg, input logic [8:0] chip, output cmd_result_e code,
                         input bit check = 1'b1);
    reg_rsp_t rsp;
    logic [31:0] result;
    logic [FREQ_W-1:0] doppler;
    logic [FREQ_W-1:0] code_corr;
    doppler   = $urandom();
    code_corr = $urandom();
    reg_write(WIN_SCHED + REG_CMD_CFG, cfg, rsp);
    reg_write(WIN_SCHED + REG_CMD_BLOCK_LO, block[31:0], rsp);
    reg_write(WIN_SCHED + REG_CMD_BLOCK_HI, 32'(block[BLOCK_W-1:32]), rsp);
    reg_write(WIN_SCHED + REG_CMD_DOPPLER, doppler, rsp);
    reg_write(WIN_SCHED + REG_CMD_CODE_CORR, code_corr, rsp);
    reg_write(WIN_SCHED + REG_CMD_CODE_CHIP, 32'(chip), rsp);
    reg_write(WIN_SCHED + REG_CMD_CODE_FRAC, $urandom(), rsp);
    reg_write(WIN_SCHED + REG_CMD_CARR_FRAC, $urandom(), rsp);
    cmd_record.valid = 1;
    cmd_record.op = op;
    cmd_record.ch = channel;
    cmd_record.block = block;
    cmd_record.cfg = cfg_from_word(cfg);
    cmd_record.words = start_words(doppler, code_corr);
    cmd_record.event_seen = 0;
    reg_write(WIN_SCHED + REG_CMD, {18'd0, 6'(channel), 4'd0, 4'(op)}, rsp);
    if (rsp.error || rsp.refused) fail("CMD write answered with an error");
    reg_read(WIN_SCHED + REG_CMD_RESULT, result);
    code = cmd_result_e'(result[3:0]);
    if (result[7:4] != 4'(op) || result[13:8] != 6'(channel))
      fail($sformatf("CMD_RESULT %h does not name the command", result));
    if (check) check_result(code, result[23:16]);
    cmd_record.valid = 0;
  endtask

  task automatic expect_command(input cmd_op_e op, input int channel, input block_t block,
                                input logic [31:0] cfg, input logic [8:0] chip,
                                input cmd_result_e expected);
    cmd_result_e code;
    command(op, channel, block, cfg, chip, code);
    if (code != expected)
      fail($sformatf(
           "op %0d channel %0d block %0d: result %0d, expected %0d",
           op,
           channel,
           block,
           code,
           expected
           ));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle(input int channel, input int limit);
    logic [31:0] state;
    for (int attempt = 0; attempt < limit; attempt++) begin
      reg_read(WIN_CHAN + REG_ADDR_W'(channel * int'(CHAN_STRIDE)) + REG_CH_STATE, state);
      if (state[1:0] == 2'd0) return;
      wait_cycles(20);
    end
    fail($sformatf("channel %0d never became idle", channel));
  endtask

  task automatic wait_running(input int channel, input block_t block, input int limit);
    for (int attempt = 0; attempt < limit; attempt++) begin
      if (ref_ch[channel].running && ref_ch[channel].next >= block) return;
      wait_cycles(10);
    end
    fail($sformatf("channel %0d did not reach block %0d", channel, block));
  endtask

  // Directed checks
  task automatic test_order_and_stop();
    logic [31:0] state;
    block_t start_block;
    start_block = writer_block[0] + 1;
    expect_command(OP_START, 0, start_block, cfg_word(0, 3, 1, MODE_OPEN, 3277), 9'd100, CMD_OK);
    expect_command(OP_START, 1, start_block, cfg_word(0, 4, 0, MODE_CLOSED, 3277), 9'd510, CMD_OK);
    wait_running(0, start_block + 12, 2000);
    wait_running(1, start_block + 12, 2000);
    expect_command(OP_START, 0, start_block, cfg_word(0, 3, 1, MODE_OPEN, 3277), 9'd0, CMD_BUSY);
    expect_command(OP_UPDATE, 1, writer_block[0] + 3, cfg_word(0, 0, 0, MODE_OPEN, 0), 9'd0,
                   CMD_BAD_ARG);
    expect_command(OP_STOP, 0, writer_block[0] + 2, '0, 9'd0, CMD_OK);
    expect_command(OP_STOP, 1, writer_block[0] + 4, '0, 9'd0, CMD_OK);
    // Draining channels refuse a start until released
    wait_cycles(3 * writer_period);
    expect_command(OP_STOP, 0, writer_block[0] + 4, '0, 9'd0, CMD_NOT_ACTIVE);
    wait_idle(0, 400);
    wait_idle(1, 400);
    reg_read(WIN_CHAN + REG_CH_STATE, state);
    if (state[7:4] != STOP_HOST) fail("last stop reason of channel 0 is not host");
  endtask

  task automatic test_busy_until_release();
    cmd_result_e code;
    block_t start_block;
    int saved;
    saved = ev_ready_pct;
    start_block = writer_block[0] + 1;
    expect_command(OP_START, 2, start_block, cfg_word(0, 1, 0, MODE_OPEN, 3277), 9'd7, CMD_OK);
    wait_running(2, start_block + 2, 2000);
    // Hold the stop event back so the channel stays draining
    ev_ready_pct = 0;
    expect_command(OP_STOP, 2, writer_block[0] + 1, '0, 9'd0, CMD_OK);
    wait_cycles(4 * writer_period);
    expect_command(OP_START, 2, writer_block[0] + 1, cfg_word(0, 1, 0, MODE_OPEN, 3277), 9'd7,
                   CMD_BUSY);
    ev_ready_pct = saved;
    wait_idle(2, 400);
    expect_command(OP_START, 2, writer_block[0] + 1, cfg_word(0, 1, 0, MODE_OPEN, 3277), 9'd7,
                   CMD_OK);
    expect_command(OP_STOP, 2, writer_block[0] + 2, '0, 9'd0, CMD_OK);
    wait_idle(2, 400);
  endtask

  // Lateness boundaries with the writer frozen
  task automatic test_late_boundaries();
    block_t writer;
    wait_cycles(5);
    writer_frozen = 1;
    wait_cycles(5);
    writer = writer_block[0];
    expect_command(OP_START, 3, writer - 15, cfg_word(0, 2, 0, MODE_OPEN, 3277), 9'd1,
                   CMD_START_LATE);
    expect_command(OP_START, 3, writer - 14, cfg_word(0, 2, 0, MODE_OPEN, 3277), 9'd1, CMD_OK);
    expect_command(OP_UPDATE, 3, writer - 1, '0, 9'd0, CMD_UPDATE_LATE);
    expect_command(OP_UPDATE, 3, writer, '0, 9'd0, CMD_OK);
    expect_command(OP_STOP, 3, writer - 1, '0, 9'd0, CMD_STOP_LATE);
    expect_command(OP_STOP, 3, writer, '0, 9'd0, CMD_OK);
    writer_frozen = 0;
    wait_idle(3, 400);
    expect_command(OP_START, NUM_CH, writer_block[0], cfg_word(0, 2, 0, MODE_OPEN, 0), 9'd1,
                   CMD_BAD_ARG);
    expect_command(OP_START, 3, writer_block[0], cfg_word(0, 14, 0, MODE_OPEN, 0), 9'd1,
                   CMD_BAD_ARG);
    expect_command(OP_START, 3, writer_block[0], cfg_word(0, 2, 0, ch_mode_e'(3), 0), 9'd1,
                   CMD_BAD_ARG);
    expect_command(OP_START, 3, writer_block[0], cfg_word(0, 2, 0, MODE_OPEN, 0), 9'd511,
                   CMD_BAD_ARG);
    // Band 1 is out of range only where the build has a single band
    if (NUM_BD == 1)
      expect_command(OP_START, 3, writer_block[0], cfg_word(1, 2, 0, MODE_OPEN, 0), 9'd1,
                     CMD_BAD_ARG);
    expect_command(OP_STOP, 3, writer_block[0] + 5, '0, 9'd0, CMD_NOT_ACTIVE);
    expect_command(cmd_op_e'(7), 3, writer_block[0] + 5, '0, 9'd0, CMD_BAD_ARG);
  endtask

  // Admission at its boundary: rate 9000 x lanes kHz and core 20000 kHz admit
  // exactly two channels.
  task automatic test_admission();
    logic [31:0] value;
    int rate;
    rate = 9000 * NUM_LN;
    expect_write(WIN_SCHED + REG_BAND_KHZ0, rate, 0, CMD_OK);
    expect_write(WIN_SCHED + REG_CORE_KHZ, 20000, 0, CMD_OK);
    expect_command(OP_START, 4, writer_block[0] + 1, cfg_word(0, 0, 0, MODE_OPEN, 3277), 9'd0,
                   CMD_OK);
    expect_command(OP_START, 5, writer_block[0] + 1, cfg_word(0, 1, 0, MODE_OPEN, 3277), 9'd0,
                   CMD_OK);
    reg_read(WIN_SCHED + REG_LOAD_KHZ, value);
    if (value != 32'(2 * rate)) fail($sformatf("LOAD_KHZ %0d, expected %0d", value, 2 * rate));
    expect_command(OP_START, 6, writer_block[0] + 1, cfg_word(0, 2, 0, MODE_OPEN, 3277), 9'd0,
                   CMD_CONFIG_REJECTED);
    expect_write(WIN_SCHED + REG_BAND_KHZ0, rate + 1, 1, CMD_CONFIG_REJECTED);
    expect_write(WIN_SCHED + REG_CORE_KHZ, 19999, 1, CMD_CONFIG_REJECTED);
    reg_read(WIN_SCHED + REG_BAND_KHZ0, value);
    if (value != 32'(rate)) fail("refused BAND_KHZ0 write changed the register");
    expect_write(WIN_SCHED + REG_UPDATE_DELAY, 3, 1, CMD_WRITE_LOCKED);
    expect_command(OP_STOP, 5, writer_block[0] + 1, '0, 9'd0, CMD_OK);
    wait_idle(5, 400);
    expect_write(WIN_SCHED + REG_BAND_KHZ0, rate + 1, 0, CMD_OK);
    expect_command(OP_START, 5, writer_block[0] + 1, cfg_word(0, 1, 0, MODE_OPEN, 3277), 9'd0,
                   CMD_CONFIG_REJECTED);
    expect_command(OP_STOP, 4, writer_block[0] + 1, '0, 9'd0, CMD_OK);
    wait_idle(4, 400);
    expect_write(WIN_SCHED + REG_CORE_KHZ, 333000, 0, CMD_OK);
    expect_write(WIN_SCHED + REG_BAND_KHZ0, 20000, 0, CMD_OK);
    if (NUM_BD > 1) expect_write(WIN_SCHED + REG_BAND_KHZ1, 20000, 0, CMD_OK);
  endtask

  // The rule's own example: the small build admits 14 channels at 21400 kHz
  // but not 21500, and the large build 48 at 20000 kHz.
  task automatic test_full_load();
    int rate;
    rate = (NUM_LN == 1) ? 21400 : 20000;
    expect_write(WIN_SCHED + REG_BAND_KHZ0, rate, 0, CMD_OK);
    if (NUM_BD > 1) expect_write(WIN_SCHED + REG_BAND_KHZ1, rate, 0, CMD_OK);
    for (int channel = 0; channel < NUM_CH; channel++) begin
      int band;
      band = channel % NUM_BD;
      expect_command(OP_START, channel, writer_block[band] + 1, cfg_word(
                     band,
                     channel % NUM_SLOTS,
                     channel % NUM_PROFILES,
                     (channel % 3 == 0) ? MODE_CLOSED : MODE_OPEN,
                     3277
                     ), 9'(channel * 7), CMD_OK);
    end
    if (NUM_LN == 1) expect_write(WIN_SCHED + REG_BAND_KHZ0, 21500, 1, CMD_CONFIG_REJECTED);
  endtask

  // Lag guard: a closed-loop channel waits at its gate while the writer moves
  task automatic test_lag_guard();
    logic [31:0] state;
    logic [31:0] max_lag;
    block_t stuck;
    block_t start_block;
    start_block  = writer_block[0] + 1;
    loop_mute[7] = 1;
    expect_command(OP_START, 7, start_block, cfg_word(0, 5, 0, MODE_CLOSED, 3277), 9'd3, CMD_OK);
    for (int attempt = 0; attempt < 400; attempt++) begin
      if (ref_ch[7].gate_armed && !ref_ch[7].on_lane && ref_ch[7].next == ref_ch[7].gate_block)
        break;
      wait_cycles(10);
    end
    writer_frozen = 1;
    wait_cycles(10);
    stuck = ref_ch[7].next;
    writer_block[0] <= stuck + 14;
    wait_cycles(300);
    reg_read(WIN_CHAN + 7 * CHAN_STRIDE + REG_CH_STATE, state);
    if (state[1:0] != 2'd1) fail($sformatf("lag guard tripped at lag 14 (state %0d)", state[1:0]));
    writer_block[0] <= stuck + 15;
    wait_cycles(50);
    reg_read(WIN_CHAN + 7 * CHAN_STRIDE + REG_CH_STATE, state);
    if (state[1:0] == 2'd1 || state[7:4] != STOP_OVERRUN)
      fail($sformatf("lag guard did not trip at lag 15 (state %h)", state));
    reg_read(WIN_SCHED + REG_MAX_LAG, max_lag);
    if (max_lag < 15) fail($sformatf("MAX_LAG %0d after a lag of 15", max_lag));
    expect_write(WIN_SCHED + REG_MAX_LAG, 0, 0, CMD_OK);
    loop_mute[7]  = 0;
    writer_frozen = 0;
    wait_idle(7, 400);
  endtask

  // Stop and restart with a loop update of the old run still on its way
  task automatic inject(input word_src_e src, input int channel, input gen_t gen,
                        input block_t apply_block, input logic stop);
    rsp_item_t item;
    item.rsp = '0;
    item.rsp.src = src;
    item.rsp.ch = ch_t'(channel);
    item.rsp.gen = gen;
    item.rsp.words.carr_word = 32'hdead_0000 | 32'(channel);
    item.rsp.words.code_word = 32'hbeef_0000;
    item.rsp.apply_block = apply_block;
    item.rsp.stop = stop;
    item.due = cycle;
    rsp_queue.push_back(item);
    wait_cycles(2);
  endtask

  task automatic test_restart_stale();
    gen_t   old_gen;
    block_t start_block;
    lane_min_cycles = 2;
    lane_max_cycles = 4;
    start_block = writer_block[0] + 1;
    expect_command(OP_START, 8, start_block, cfg_word(0, 6, 0, MODE_CLOSED, 3277), 9'd3, CMD_OK);
    wait_running(8, start_block + 8, 2000);
    expect_command(OP_STOP, 8, writer_block[0], '0, 9'd0, CMD_OK);
    wait_idle(8, 400);
    old_gen = ref_ch[8].gen;
    expect_command(OP_START, 8, writer_block[0] + 1, cfg_word(0, 6, 0, MODE_CLOSED, 3277), 9'd9,
                   CMD_OK);
    // Updates of the old run and one of the wrong source must all be dropped
    inject(WSRC_LOOP, 8, old_gen, writer_block[0] + 1, 1'b0);
    inject(WSRC_HOST, 8, old_gen, writer_block[0] + 1, 1'b0);
    inject(WSRC_LOOP, 8, old_gen, writer_block[0] + 1, 1'b1);
    inject(WSRC_HOST, 8, old_gen + 1'b1, writer_block[0] + 1, 1'b0);
    wait_running(8, writer_block[0] + 3, 2000);
    expect_command(OP_STOP, 8, writer_block[0] + 1, '0, 9'd0, CMD_OK);
    wait_idle(8, 400);
    lane_min_cycles = 10;
    lane_max_cycles = 40;
  endtask

  // Input lost stops every running channel of the band
  task automatic test_input_lost();
    logic [31:0] state;
    expect_command(OP_START, 9, writer_block[0] + 1, cfg_word(0, 7, 0, MODE_OPEN, 3277), 9'd3,
                   CMD_OK);
    expect_command(OP_START, 10, writer_block[0] + 4, cfg_word(0, 8, 0, MODE_CLOSED, 3277), 9'd3,
                   CMD_OK);
    wait_running(9, writer_block[0] + 1, 2000);
    @(posedge clk);
    input_lost[0] <= 1'b1;
    @(posedge clk);
    input_lost[0] <= 1'b0;
    wait_idle(9, 400);
    wait_idle(10, 400);
    reg_read(WIN_CHAN + 9 * CHAN_STRIDE + REG_CH_STATE, state);
    if (state[7:4] != STOP_INPUT_LOST) fail("channel 9 did not stop with INPUT_LOST");
    reg_read(WIN_CHAN + 10 * CHAN_STRIDE + REG_CH_STATE, state);
    if (state[7:4] != STOP_INPUT_LOST) fail("channel 10 did not stop with INPUT_LOST");
  endtask

  // Host stop and LOST stop at one block with an update delay of 0: the
  // write-back of the dump block closes the gate at the host stop block, and
  // the loop answers only after the channel has reached it. First the loop
  // answers with stop (LOST must win), then with a plain update (HOST).
  task automatic test_host_lost_tie();
    localparam int CHANNEL = 12;
    logic [31:0] state;
    gate_delay = 0;
    for (int trial = 0; trial < 2; trial++) begin
      block_t dump_block;
      block_t stop_block;
      bit lost;
      lost = (trial == 0);
      expect_command(OP_START, CHANNEL, writer_block[0] + 1, cfg_word(0, 10, 0, MODE_CLOSED, 3277),
                     9'd3, CMD_OK);
      wait_running(CHANNEL, writer_block[0] + 1, 2000);
      dump_block = ref_ch[CHANNEL].next + 2;
      dump_block += block_t'(dump_every) - dump_block % block_t'(dump_every);
      stop_block = dump_block + 1;
      expect_command(OP_STOP, CHANNEL, stop_block, '0, 9'd0, CMD_OK);

      // Only the gate of the dump block waits for the test
      wait_running(CHANNEL, dump_block - block_t'(dump_every) + 1, 4000);
      loop_mute[CHANNEL] = 1;
      wait_running(CHANNEL, stop_block, 4000);
      wait_cycles(writer_period);
      reg_read(WIN_CHAN + CHANNEL * CHAN_STRIDE + REG_CH_STATE, state);
      if (state[1:0] != 2'd1)
        fail(
            $sformatf(
            "channel %0d ended at its host stop block before the loop answered (%h)", CHANNEL, state
            ));
      if (!ref_ch[CHANNEL].gate_armed || ref_ch[CHANNEL].gate_block != stop_block)
        fail($sformatf("channel %0d gate not closed at the stop block %0d", CHANNEL, stop_block));
      inject(WSRC_LOOP, CHANNEL, ref_ch[CHANNEL].gen, stop_block, lost);
      loop_mute[CHANNEL] = 0;
      wait_idle(CHANNEL, 400);
      reg_read(WIN_CHAN + CHANNEL * CHAN_STRIDE + REG_CH_STATE, state);
      if (state[7:4] != (lost ? STOP_LOST : STOP_HOST))
        fail($sformatf(
             "channel %0d tie of host and %s update ended with reason %0d",
             CHANNEL,
             lost ? "LOST" : "plain",
             state[7:4]
             ));
    end
    gate_delay = DELAY_BLOCKS;
  endtask

  // Timeline of one channel around one CMD write, for the judge race. Every
  // stamp is the cycle in which the DUT saw the value.
  int watch_ch = -1;
  bit watch_cmd_seen;
  bit watch_stop_seen;
  bit watch_release_seen;
  bit watch_rsp_seen;
  bit watch_wreq_seen;
  longint unsigned watch_cmd_cycle;
  longint unsigned watch_stop_cycle;
  longint unsigned watch_release_cycle;
  longint unsigned watch_rsp_cycle;
  longint unsigned watch_wreq_cycle;

  always @(posedge clk) begin
    if (watch_ch >= 0) begin
      if (!watch_cmd_seen && reg_bus.req.valid && reg_bus.req.write &&
          reg_bus.req.addr == WIN_SCHED + REG_CMD)
      begin
        watch_cmd_seen  = 1;
        watch_cmd_cycle = cycle;
      end else if (watch_cmd_seen && !watch_rsp_seen && reg_bus.rsp.valid) begin
        watch_rsp_seen  = 1;
        watch_rsp_cycle = cycle;
      end
      if (watch_cmd_seen && !watch_wreq_seen && wreq_valid) begin
        watch_wreq_seen  = 1;
        watch_wreq_cycle = cycle;
      end
      if (!watch_stop_seen && ev_valid && ev.kind == EV_STOP && int'(ev.ch) == watch_ch) begin
        watch_stop_seen  = 1;
        watch_stop_cycle = cycle;
      end
      if (!watch_release_seen && released_valid && int'(released_ch) == watch_ch) begin
        watch_release_seen  = 1;
        watch_release_cycle = cycle;
      end
    end
  end

  function automatic void watch(input int channel);
    watch_cmd_seen = 0;
    watch_stop_seen = 0;
    watch_release_seen = 0;
    watch_rsp_seen = 0;
    watch_wreq_seen = 0;
    watch_ch = channel;
  endfunction

  // The stop event is out in the cycle the channel turns draining, and the
  // channel is idle from the cycle after its release
  function automatic ch_state_e watched_state(input longint unsigned at);
    if (!watch_stop_seen || at < watch_stop_cycle) return CH_ACTIVE;
    if (watch_release_seen && at > watch_release_cycle) return CH_IDLE;
    return CH_DRAINING;
  endfunction

  // An accepted start or update is decided in the cycle before its word
  // request, any other command two cycles before its response
  function automatic ch_state_e judged_state(input cmd_result_e code);
    if (code == CMD_OK && watch_wreq_seen) return watched_state(watch_wreq_cycle - 1);
    return watched_state(watch_rsp_cycle - 2);
  endfunction

  // Bring the channel up on a frozen writer and wait until it has run every
  // complete block and is off its lane
  task automatic race_start(input int channel);
    block_t writer;
    writer = writer_block[0];
    expect_command(OP_START, channel, writer - 2, cfg_word(0, 9, 0, MODE_OPEN, 3277), 9'd5, CMD_OK);
    wait_running(channel, writer, 2000);
    wait_cycles(20);
    if (ref_ch[channel].on_lane || ref_ch[channel].next != writer)
      fail($sformatf("channel %0d did not settle at the writer block", channel));
  endtask

  // Judge race. We move the channel (INPUT_LOST stop and a quick release, or
  // a held release) at every offset after the CMD write and compare the
  // result with the channel's state in the cycle the command was decided.
  task automatic test_judge_race();
    localparam int CHANNEL = 11;
    localparam int OFFSETS = 8;
    int saved_ev_ready;
    saved_ev_ready = ev_ready_pct;
    ev_ready_pct   = 100;
    wait_cycles(5);
    writer_frozen = 1;
    wait_cycles(5);

    // Stop and update while the channel stops and is released
    release_min = 0;
    release_max = 0;
    for (int trial = 0; trial < 2 * OFFSETS; trial++) begin
      cmd_op_e op;
      cmd_result_e code;
      ch_state_e judged;
      int offset;
      op = (trial < OFFSETS) ? OP_STOP : OP_UPDATE;
      offset = trial % OFFSETS;
      race_start(CHANNEL);
      watch(CHANNEL);
      fork
        command(op, CHANNEL, writer_block[0] + 5, '0, 9'd0, code, 1'b0);
        begin
          wait (watch_cmd_seen);
          repeat (offset) @(posedge clk);
          input_lost[0] <= 1'b1;
          @(posedge clk);
          input_lost[0] <= 1'b0;
        end
      join
      if (!watch_rsp_seen) fail("judge race: no response seen");
      judged = judged_state(code);
      if ((code == CMD_OK) != (judged == CH_ACTIVE) || (code != CMD_OK && code != CMD_NOT_ACTIVE))
        fail($sformatf(
             {
               "judge race: op %0d, lost at +%0d: result %0d, channel %0s when decided ",
               "(CMD at %0d, stop at %0d, release at %0d, response at %0d)"
             },
             op,
             offset,
             code,
             judged.name(),
             watch_cmd_cycle,
             watch_stop_cycle,
             watch_release_cycle,
             watch_rsp_cycle
             ));
      if (code == CMD_OK && op == OP_STOP && ref_ch[CHANNEL].running) begin
        ref_ch[CHANNEL].host_stop_valid = 1;
        ref_ch[CHANNEL].host_stop_block = writer_block[0] + 5;
      end
      wait_idle(CHANNEL, 400);
      watch_ch = -1;
    end
    release_min = 3;
    release_max = 200;

    // Start while the channel drains, released at every offset
    for (int offset = 0; offset < OFFSETS; offset++) begin
      cmd_result_e code;
      ch_state_e   judged;
      race_start(CHANNEL);
      release_held = 1;
      expect_command(OP_STOP, CHANNEL, writer_block[0], '0, 9'd0, CMD_OK);
      for (int attempt = 0; attempt < 100 && held_releases.size() == 0; attempt++) begin
        wait_cycles(5);
      end
      release_held = 0;
      if (held_releases.size() != 1) fail("judge race: stop event of the channel not seen");
      watch(CHANNEL);
      watch_stop_seen  = 1;
      watch_stop_cycle = 0;
      fork
        command(OP_START, CHANNEL, writer_block[0], cfg_word(0, 9, 0, MODE_OPEN, 3277), 9'd5, code);
        begin
          release_item_t item;
          wait (watch_cmd_seen);
          repeat (offset) @(posedge clk);
          item = held_releases.pop_front();
          item.due = cycle;
          release_queue.push_back(item);
        end
      join
      judged = judged_state(code);
      if (code == CMD_BUSY) begin
        if (judged != CH_DRAINING)
          fail($sformatf(
               {
                 "judge race: start refused BUSY, released at +%0d, channel %0s when decided ",
                 "(CMD at %0d, release at %0d, response at %0d)"
               },
               offset,
               judged.name(),
               watch_cmd_cycle,
               watch_release_cycle,
               watch_rsp_cycle
               ));
        wait_idle(CHANNEL, 400);
      end else if (code == CMD_OK) begin
        if (judged != CH_IDLE)
          fail($sformatf(
               "judge race: start accepted, released at +%0d, channel %0s when decided",
               offset,
               judged.name()
               ));
        expect_command(OP_STOP, CHANNEL, writer_block[0], '0, 9'd0, CMD_OK);
        wait_idle(CHANNEL, 400);
      end else begin
        fail($sformatf("judge race: start released at +%0d gave result %0d", offset, code));
      end
      watch_ch = -1;
    end

    writer_frozen = 0;
    ev_ready_pct  = saved_ev_ready;
  endtask

  // Random commands with backpressure everywhere
  task automatic test_random(input int commands);
    for (int index = 0; index < commands; index++) begin
      cmd_result_e code;
      int channel;
      int pick;
      int band;
      block_t block;
      channel = $urandom_range(NUM_CH - 1);
      pick = $urandom_range(9);
      band = ref_ch[channel].running ? int'(ref_ch[channel].band) : $urandom_range(NUM_BD - 1);
      block = writer_block[band] + block_t'($urandom_range(6)) - 1;
      if (pick < 4) begin
        command(OP_START, channel, block, cfg_word(
                band,
                $urandom_range(
                    NUM_SLOTS - 1
                ),
                $urandom_range(
                    3
                ),
                ch_mode_e'($urandom_range(
                    2
                )),
                $urandom_range(
                    65535)
                ), 9'($urandom_range(510)), code);
      end else if (pick < 7) begin
        command(OP_STOP, channel, block + block_t'($urandom_range(20)), '0, 9'd0, code);
      end else begin
        command(OP_UPDATE, channel, block + block_t'($urandom_range(20)), '0, 9'd0, code);
      end
      wait_cycles($urandom_range(1, 300));
    end
  endtask

  task automatic stop_all();
    for (int channel = 0; channel < NUM_CH; channel++) begin
      cmd_result_e code;
      if (ref_ch[channel].running) begin
        command(OP_STOP, channel, writer_block[ref_ch[channel].band] + 1, '0, 9'd0, code);
      end
    end
    for (int channel = 0; channel < NUM_CH; channel++) begin
      wait_idle(channel, 600);
    end
  endtask

  // Reset in traffic, then a read in the first cycle after it. A reset of one
  // cycle is low at exactly one clock edge.
  task automatic test_reset_in_traffic(input int reset_cycles);
    reg_rsp_t rsp;
    logic [31:0] value;
    test_full_load();
    wait_cycles(2000);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(reset_cycles);
    rst_n <= 1'b1;
    reg_bus.req <= '{valid: 1'b1, write: 1'b0, addr: WIN_SCHED + REG_BAND_KHZ0, wdata: '0};
    @(posedge clk);
    do @(posedge clk); while (!reg_bus.rsp.valid);
    value = reg_bus.rsp.rdata;
    reg_bus.req.valid <= 1'b0;
    @(posedge clk);
    if (value != 32'd20000) fail($sformatf("BAND_KHZ0 after reset reads %0d", value));
    reg_read(WIN_SCHED + REG_ACTIVE_LO, value);
    if (value != 0) fail("channels active after reset");
    reg_write(WIN_SCHED + REG_MAX_LAG, 0, rsp);
    expect_command(OP_START, 0, writer_block[0] + 1, cfg_word(0, 0, 0, MODE_CLOSED, 3277), 9'd0,
                   CMD_OK);
    wait_running(0, writer_block[0] + 3, 3000);
    stop_all();
  endtask

  initial begin
    logic [31:0] max_lag;
    rst_n = 1'b0;
    bus.drive_on_falling = 0;
    for (int band = 0; band < NUM_BD; band++) begin
      writer_block[band] = block_t'(20 + band);
      input_lost[band]   = 1'b0;
    end
    for (int lane = 0; lane < NUM_LN; lane++) begin
      wb_valid[lane] = 1'b0;
      wb[lane] = '0;
      disp_ready[lane] = 1'b0;
    end
    ev_ready = 1'b0;
    wreq_ready = 1'b0;
    wrsp_valid = 1'b0;
    wrsp = '0;
    released_valid = 1'b0;
    released_ch = '0;
    for (int channel = 0; channel < NUM_CH; channel++) loop_mute[channel] = 0;
    cmd_record.valid = 0;
    cmd_record.event_seen = 0;
    writer_period = (NUM_LN == 1) ? 700 : 500;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    $display("order and stop");
    test_order_and_stop();
    $display("busy until release");
    test_busy_until_release();
    $display("late boundaries");
    test_late_boundaries();
    $display("admission");
    test_admission();
    $display("lag guard");
    test_lag_guard();
    $display("restart with stale items");
    test_restart_stale();
    $display("input lost");
    test_input_lost();
    $display("host and LOST stop tie");
    test_host_lost_tie();
    $display("judge race");
    test_judge_race();
    $display("full load");
    overrun_stops = 0;
    test_full_load();
    wait_cycles(40 * writer_period);
    reg_read(WIN_SCHED + REG_MAX_LAG, max_lag);
    $display("full load: MAX_LAG %0d, OVERRUN stops %0d", max_lag, overrun_stops);
    if (overrun_stops != 0) fail("OVERRUN at an admitted load");
    stop_all();
    $display("random traffic");
    lost_permille = 100;
    abandon_permille = 5;
    ev_ready_pct = 50;
    disp_ready_pct = 60;
    test_random(150);
    stop_all();
    lost_permille = 0;
    abandon_permille = 0;
    $display("reset in traffic");
    test_reset_in_traffic(4);
    $display("one-cycle reset in traffic");
    test_reset_in_traffic(1);

    $display("starts %0d, stops %0d, dispatches %0d", starts_seen, stops_seen, dispatches_seen);
    if (dispatches_seen < 100) fail("too few dispatches to mean anything");
    if (errors == 0) $display("PASS tb_sched");
    else begin
      $display("FAIL tb_sched with %0d errors", errors);
      $fatal(1, "tb_sched failed");
    end
    $finish;
  end

endmodule
