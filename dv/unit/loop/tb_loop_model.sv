// Loop processor against the reference model, every update and annotation bit-exact
module tb_loop_model;
  import jsh_pkg::*;
  import jsh_model_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int LANES = 6;
  localparam int LIVES_PER_LANE = 5;
  localparam int DRAIN_CYCLES = 4000;
  localparam logic [31:0] LOST_MS = 32'd60;

  typedef enum int {
    STYLE_SIGNAL,
    STYLE_RANDOM,
    STYLE_EQUAL
  } style_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  jsh_reg_if reg_bus (.clk(clk));
  logic ev_valid;
  event_t ev;
  logic ev_ready;
  logic cev_valid;
  chain_event_t cev;
  logic cev_ready;
  logic upd_valid;
  nco_update_t upd;
  logic upd_ready;
  logic [NUM_PROFILES-1:0] profile_in_use;
  logic sym_valid;
  sym_switch_t sym;
  logic [NUM_BANDS-1:0] cal_active;
  sidx_t cal_start[NUM_BANDS];
  sidx_t cal_end[NUM_BANDS];
  logic [3:0] cal_epoch0[NUM_BANDS];
  logic [NUM_BANDS-1:0] cal_first_odd;
  cal_coef_t cal_c1[NUM_BANDS][NUM_SLOTS];
  cal_coef_t cal_c3[NUM_BANDS][NUM_SLOTS];
  logic cal_valid;
  cal_result_t cal_result;

  jsh_loop_proc u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reg_req       (reg_bus.req),
      .o_reg_rsp       (reg_bus.rsp),
      .i_ev_valid      (ev_valid),
      .i_ev            (ev),
      .o_ev_ready      (ev_ready),
      .o_cev_valid     (cev_valid),
      .o_cev           (cev),
      .i_cev_ready     (cev_ready),
      .o_upd_valid     (upd_valid),
      .o_upd           (upd),
      .i_upd_ready     (upd_ready),
      .i_profile_in_use(profile_in_use),
      .i_sym_valid     (sym_valid),
      .i_sym           (sym),
      .i_cal_active    (cal_active),
      .i_cal_start     (cal_start),
      .i_cal_end       (cal_end),
      .i_cal_epoch0    (cal_epoch0),
      .i_cal_first_odd (cal_first_odd),
      .i_cal_c1        (cal_c1),
      .i_cal_c3        (cal_c3),
      .o_cal_valid     (cal_valid),
      .o_cal_result    (cal_result)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Random backpressure on both outputs
  int stall_percent = 25;

  always @(posedge clk) begin
    cev_ready <= ($urandom_range(99) >= stall_percent);
    upd_ready <= ($urandom_range(99) >= stall_percent);
  end

  // Register bus, requests driven from the rising edge
  jsh_reg_driver bus = new(reg_bus);

  initial begin
    bus.drive_on_falling = 0;
    bus.edge_first = 1;
  end

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    reg_rsp_t rsp;
    bus.write(addr, wdata, rsp);
    if (rsp.error || rsp.refused) fail($sformatf("write to %h refused", addr));
  endtask

  // Model of every channel and the outputs it expects, kept per channel
  jsh_loop_regs model_regs;
  jsh_loop_channel model_channel[NUM_CHANNELS];
  bit running[NUM_CHANNELS];
  gen_t channel_gen[NUM_CHANNELS];
  chain_event_t cev_expect[NUM_CHANNELS][$];
  nco_update_t upd_expect[NUM_CHANNELS][$];

  function automatic loop_ann_t model_ann(input int ch, input ev_kind_e kind);
    loop_ann_t ann;
    ann = '0;
    ann.state = trk_state_e'(model_channel[ch].state);
    ann.phase_lock = model_channel[ch].phase_lock;
    ann.freq_lock = model_channel[ch].freq_lock;
    ann.code_lock = model_channel[ch].code_lock;
    ann.coasted = (kind == EV_DUMP) && model_channel[ch].last_blanked;
    ann.blanked = (kind == EV_DUMP || kind == EV_LATCH) && model_channel[ch].last_blanked;
    ann.cn0 = CN0_W'(model_channel[ch].cn0);
    ann.doppler = FREQ_W'(model_channel[ch].doppler);
    ann.coh_ms = 4'd1;
    return ann;
  endfunction

  // Read through a signed argument so that the packed member sign-extends
  function automatic longint acc_value(input logic signed [ACC_W-1:0] value);
    return longint'(value);
  endfunction

  // Exercise counts
  int dumps_checked = 0;
  int updates_checked = 0;
  int pll_seen = 0;
  int freq_lock_seen = 0;
  int pll_left = 0;
  int lost_seen = 0;
  int cn0_nonzero = 0;
  int equal_period_ends = 0;
  int blank_kinds[7] = '{0, 0, 0, 0, 0, 0, 0};
  int blanked_dumps = 0;
  int blanked_latches = 0;

  // Expected outputs of one event, in the order the unit handles them
  function automatic void expect_event(input event_t event_in, input style_e style);
    int ch;
    chain_event_t forwarded;
    corr_acc_t acc;
    start_payload_t payload;
    nco_update_t update;
    bit stop;
    bit was_pll;
    ch = int'(event_in.ch);
    forwarded = '0;
    forwarded.ev = event_in;
    case (event_in.kind)
      EV_START: begin
        payload = start_payload_t'(event_in.payload[$bits(start_payload_t)-1:0]);
        model_channel[ch] = new(
            model_regs,
            int'(event_in.mode),
            int'(event_in.profile),
            payload.doppler,
            payload.code_corr
        );
        running[ch] = 1'b1;
      end
      EV_DUMP: begin
        bit period_was_open;
        longint arms[10];
        acc = corr_acc_t'(event_in.payload);
        period_was_open = model_channel[ch].period_open;
        arms = '{
            acc_value(acc.e_i),
            acc_value(acc.e_q),
            acc_value(acc.p_i),
            acc_value(acc.p_q),
            acc_value(acc.l_i),
            acc_value(acc.l_q),
            acc_value(acc.n_i),
            acc_value(acc.n_q),
            acc_value(acc.h_i),
            acc_value(acc.h_q)
        };
        was_pll = (model_channel[ch].state == TRK_PLL);
        stop = model_channel[ch].dump(arms[0], arms[1], arms[2], arms[3], arms[4], arms[5], arms[6],
                                      arms[7], arms[8], arms[9], 1'b0,
                                      jsh_loop_channel::blank_coasts(event_in.blank));
        blanked_dumps += model_channel[ch].last_blanked;
        if (style == STYLE_EQUAL && period_was_open && !model_channel[ch].period_open) begin
          equal_period_ends++;
        end
        if (event_in.mode == MODE_CLOSED) begin
          update = '0;
          update.ch = event_in.ch;
          update.gen = event_in.gen;
          update.band = event_in.band;
          update.slot = event_in.slot;
          update.doppler = FREQ_W'(model_channel[ch].doppler);
          update.code_corr = FREQ_W'(model_channel[ch].code_corr);
          update.apply_block = event_in.apply_block;
          update.stop = stop;
          upd_expect[ch].push_back(update);
        end
        if (model_channel[ch].state == TRK_PLL) pll_seen++;
        if (was_pll && model_channel[ch].state == TRK_PULL_IN) pll_left++;
        if (model_channel[ch].freq_lock) freq_lock_seen++;
        if (model_channel[ch].state == TRK_LOST) lost_seen++;
        if (model_channel[ch].cn0 != 0) cn0_nonzero++;
      end
      EV_LATCH: blanked_latches += model_channel[ch].last_blanked;
      default: ;
    endcase
    forwarded.loop = model_ann(ch, event_in.kind);
    cev_expect[ch].push_back(forwarded);
    if (event_in.kind == EV_STOP) running[ch] = 1'b0;
  endfunction

  // Output checkers
  always @(posedge clk) begin
    if (rst_n && cev_valid && cev_ready) begin
      int ch;
      ch = int'(cev.ev.ch);
      if (ch >= NUM_CHANNELS || cev_expect[ch].size() == 0) begin
        fail($sformatf("chain event of channel %0d not expected", ch));
      end else begin
        chain_event_t want;
        want = cev_expect[ch].pop_front();
        if (cev.ev !== want.ev)
          fail($sformatf("channel %0d: forwarded event differs from the input", ch));
        if (cev.mtm !== '0) fail($sformatf("channel %0d: meander annotation not zero", ch));
        if (cev.loop !== want.loop) begin
          fail($sformatf(
               "channel %0d epoch %0d: annotation %h, model %h (state, locks, coasted, cn0, doppler, coh)",
               ch,
               cev.ev.epoch,
               cev.loop,
               want.loop
               ));
        end
        if (cev.ev.kind == EV_DUMP) dumps_checked++;
      end
    end
    if (rst_n && upd_valid && upd_ready) begin
      int ch;
      ch = int'(upd.ch);
      if (ch >= NUM_CHANNELS || upd_expect[ch].size() == 0) begin
        fail($sformatf("update of channel %0d not expected", ch));
      end else begin
        nco_update_t want;
        want = upd_expect[ch].pop_front();
        if (upd !== want) begin
          fail($sformatf(
               "channel %0d update: doppler %h code_corr %h stop %0d block %0d, model %h %h %0d %0d",
               ch,
               upd.doppler,
               upd.code_corr,
               upd.stop,
               upd.apply_block,
               want.doppler,
               want.code_corr,
               want.stop,
               want.apply_block
               ));
        end
        updates_checked++;
      end
    end
  end

  // Stimulus of one lane: a channel run at a time, with its own dump style
  typedef struct {
    int ch;
    int life;
    int events_left;
    style_e style;
    ch_mode_e mode;
    int profile;
    int bits;
    real amplitude;
    real noise_ratio;
    int slip_below;
    real phase;
    real phase_step;
    longint epoch;
  } lane_t;

  lane_t lanes[LANES];
  gen_t next_gen = '0;

  function automatic logic signed [ACC_W-1:0] random_acc(input int bits);
    longint span;
    span = longint'(1) << (bits - 1);
    return ACC_W'(longint'($urandom_range(32'(2 * span - 1))) - span);
  endfunction

  function automatic logic signed [ACC_W-1:0] to_acc(input real value);
    real limit;
    limit = 2.0 ** (ACC_W - 1) - 1.0;
    if (value > limit) value = limit;
    if (value < -limit) value = -limit;
    return ACC_W'($rtoi(value + ((value < 0.0) ? -0.5 : 0.5)));
  endfunction

  function automatic corr_acc_t make_dump(inout lane_t lane);
    corr_acc_t acc;
    real noise;
    real c;
    real s;
    acc = '0;
    case (lane.style)
      STYLE_SIGNAL: begin
        noise = lane.amplitude * lane.noise_ratio;
        c = lane.amplitude * $cos(2.0 * 3.14159265358979 * lane.phase);
        s = lane.amplitude * $sin(2.0 * 3.14159265358979 * lane.phase);
        acc.p_i = to_acc(c + noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.p_q = to_acc(s + noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.e_i = to_acc(0.7 * c + noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.e_q = to_acc(0.7 * s + noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.l_i = to_acc(0.6 * c + noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.l_q = to_acc(0.6 * s + noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.n_i = to_acc(noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.n_q = to_acc(noise * ($urandom_range(2000) / 1000.0 - 1.0));
        acc.h_i = to_acc(c / 2.0 + noise * ($urandom_range(2000) / 1000.0 - 1.0) / 2.0);
        acc.h_q = to_acc(s / 2.0 + noise * ($urandom_range(2000) / 1000.0 - 1.0) / 2.0);
        lane.phase += lane.phase_step;
        if (lane.events_left < lane.slip_below) lane.phase += 0.07;
      end
      STYLE_RANDOM: begin
        acc.e_i = random_acc(lane.bits);
        acc.e_q = random_acc(lane.bits);
        acc.p_i = random_acc(lane.bits);
        acc.p_q = random_acc(lane.bits);
        acc.l_i = random_acc(lane.bits);
        acc.l_q = random_acc(lane.bits);
        acc.n_i = random_acc(lane.bits);
        acc.n_q = random_acc(lane.bits);
        if ($urandom_range(9) != 0) begin
          acc.h_i = random_acc(lane.bits);
          acc.h_q = random_acc(lane.bits);
        end
      end
      default: begin
        // Prompt and noise arm alike, so that PS equals NS over the period
        acc.e_i = random_acc(lane.bits);
        acc.e_q = random_acc(lane.bits);
        acc.l_i = random_acc(lane.bits);
        acc.l_q = random_acc(lane.bits);
        do begin
          acc.n_i = random_acc(lane.bits);
          acc.n_q = random_acc(lane.bits);
        end while (acc.n_i == 0 && acc.n_q == 0);
        acc.p_i = acc.n_i;
        acc.p_q = acc.n_q;
        acc.h_i = random_acc(lane.bits);
        acc.h_q = random_acc(lane.bits);
      end
    endcase
    return acc;
  endfunction

  // Half-epoch counts of a dump: 0 none flagged, 1 a few, 2 exactly half, 3 just over half,
  // 4 a whole first half, 5 a whole second half, 6 the whole epoch. A wholly blanked epoch has
  // zero accumulators, as a lane gives it.
  bit blank_stimulus = 1'b0;

  function automatic blank_counts_t make_blank(inout corr_acc_t acc);
    blank_counts_t counts;
    int kind;
    int n1;
    int n2;
    int total;
    n1 = $urandom_range(0, 9) == 0 ? 0 : $urandom_range(100, 20000);
    n2 = $urandom_range(100, 20000);
    total = n1 + n2;
    counts = '{first_samples: 16'(n1), first_blanked: '0, second_samples: 16'(n2), second_blanked: '0};
    kind = ($urandom_range(2) == 0) ? $urandom_range(1, 6) : 0;
    if (kind == 2 && total % 2 == 1) kind = 3;
    case (kind)
      1: begin
        counts.first_blanked = 16'($urandom_range(0, n1 / 3));
        counts.second_blanked = 16'($urandom_range(0, n2 / 3));
      end
      2, 3: begin
        int flagged;
        flagged = total / 2 + (kind == 3);
        counts.first_blanked = 16'((n1 > flagged) ? flagged : ((n1 > 0) ? n1 - 1 : 0));
        counts.second_blanked = 16'(flagged - int'(counts.first_blanked));
      end
      4: begin
        counts.first_blanked = 16'(n1);
        counts.second_blanked = 16'($urandom_range(0, n2 / 4));
      end
      5: begin
        counts.first_blanked = 16'($urandom_range(0, n1 / 4));
        counts.second_blanked = 16'(n2);
      end
      6: begin
        counts.first_blanked = 16'(n1);
        counts.second_blanked = 16'(n2);
        acc = '0;
      end
      default: ;
    endcase
    blank_kinds[kind]++;
    return counts;
  endfunction

  function automatic int free_channel();
    int ch;
    bit taken;
    do begin
      ch = $urandom_range(NUM_CHANNELS - 1);
      taken = running[ch];
      foreach (lanes[other]) if (lanes[other].ch == ch) taken = 1'b1;
    end while (taken);
    return ch;
  endfunction

  function automatic void new_life(input int lane_index);
    lane_t lane;
    lane = lanes[lane_index];
    lanes[lane_index].ch = -1;
    lane.ch = free_channel();
    lane.style = style_e'($urandom_range(2));
    lane.mode = ($urandom_range(4) == 0) ? MODE_OPEN : MODE_CLOSED;
    // The first runs of lanes 0 to 2 are one of each style, closed loop and long
    if (lane.life == 0 && lane_index < 3) begin
      lane.style = style_e'(lane_index);
      lane.mode  = MODE_CLOSED;
    end
    lane.events_left = (lane.life == 0 && lane_index < 3) ? 200 : $urandom_range(30, 200);
    lane.profile = $urandom_range(NUM_PROFILES - 1);
    lane.bits = (lane.style == STYLE_EQUAL) ? $urandom_range(2, 7) : $urandom_range(3, ACC_W);
    lane.amplitude = 2.0 ** ($urandom_range(60, 260) / 10.0);
    // Noise up to the signal level, so that the spread metrics of the frequency lock move
    // about their thresholds
    lane.noise_ratio = (lane.life == 0 && lane_index < 3) ? 1.0 / 40.0 :
        2.0 ** (-1.0 * $urandom_range(50) / 10.0);
    lane.phase = ($urandom_range(120) - 60.0) / 1000.0;
    // Some signal lives run long and lose the carrier for their last 700 events, enough for
    // the slowest phase metric to clear phase lock in PLL. The first life of lane 3 is one.
    lane.slip_below = 0;
    if (lane.life == 0 && lane_index == 3) begin
      lane.style = STYLE_SIGNAL;
      lane.mode = MODE_CLOSED;
      lane.noise_ratio = 1.0 / 40.0;
    end
    if (lane.style == STYLE_SIGNAL && (lane.life == 0 && lane_index == 3 || $urandom_range(
            2
        ) == 0)) begin
      lane.events_left = 1000;
      lane.slip_below  = 700;
    end
    lane.phase_step = ($urandom_range(20) - 10.0) / 100000.0;
    lane.epoch = 0;
    lanes[lane_index] = lane;
  endfunction

  function automatic event_t lane_event(input int lane_index);
    event_t event_out;
    start_payload_t payload;
    lane_t lane;
    lane = lanes[lane_index];
    event_out = '0;
    event_out.ch = ch_t'(lane.ch);
    event_out.band = BAND_W'(lane.ch % NUM_BANDS);
    event_out.slot = slot_idx_t'(lane.ch % NUM_SLOTS);
    event_out.mode = lane.mode;
    event_out.profile = PROFILE_W'(lane.profile);
    if (!running[lane.ch]) begin
      next_gen = next_gen + 1'b1;
      channel_gen[lane.ch] = next_gen;
      event_out.kind = EV_START;
      payload = '0;
      payload.doppler = $urandom();
      payload.code_corr = ($urandom_range(3) == 0) ? $urandom() :
          32'($signed($urandom_range(2000)) - 1000);
      event_out.payload = PAYLOAD_W'(payload);
    end else if (lane.events_left == 0) begin
      event_out.kind   = EV_STOP;
      event_out.reason = STOP_HOST;
    end else if ($urandom_range(19) == 0) begin
      event_out.kind = EV_LATCH;
      event_out.payload = PAYLOAD_W'({$urandom(), $urandom(), $urandom(), $urandom()});
      lane.events_left--;
    end else begin
      corr_acc_t acc;
      event_out.kind = EV_DUMP;
      lane.epoch++;
      acc = make_dump(lane);
      if (blank_stimulus) event_out.blank = make_blank(acc);
      event_out.payload = acc;
      lane.events_left--;
    end
    event_out.gen = channel_gen[lane.ch];
    event_out.epoch = EPOCH_W'(lane.epoch);
    event_out.sample = sidx_t'(lane.epoch * 20000 + 37);
    event_out.apply_block = block_t'((lane.epoch * 20000 + 37) / 256 + 3);
    lanes[lane_index] = lane;
    return event_out;
  endfunction

  task automatic send_event(input event_t event_in, input style_e style);
    expect_event(event_in, style);
    @(posedge clk);
    ev_valid <= 1'b1;
    ev <= event_in;
    do @(posedge clk); while (!ev_ready);
    ev_valid <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  // Profile gains: random mantissa and shift, mirrored into the model
  task automatic random_profiles();
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      for (int k = 0; k < 9; k++) begin
        logic [31:0] value;
        value = {11'b0, 5'($urandom_range(4, 31)), 16'($urandom())};
        if ($urandom_range(4) == 0) value = '0;
        reg_write(WIN_LOOP + REG_LOOP_PROFILE0 + 16'(profile * 'h40 + k * 4), value);
        model_regs.profiles[profile].gains[k] = value;
      end
    end
    reg_write(WIN_LOOP + REG_LOOP_LOST_MS, LOST_MS);
    model_regs.lost_ms = LOST_MS;
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] want);
    reg_rsp_t rsp;
    bus.read(addr, rsp.rdata, rsp);
    if (rsp.error || rsp.rdata !== want)
      fail($sformatf("register %h reads %h (error %0b), expected %h", addr, rsp.rdata, rsp.error, want));
  endtask

  // Core reset low at exactly one clock edge with events in the unit and outputs owed. The model
  // forgets every channel, the registers go back to their reset values, and each lane begins a
  // new life. At the first edge out of reset the first lane's start waits on the event input and
  // a read of LOST_MS on the bus.
  task automatic reset_one_edge(output int started_ch);
    event_t start;
    reg_rsp_t rsp;
    int first;
    rst_n <= 1'b0;
    @(posedge clk);
    model_regs = new();
    foreach (running[ch]) begin
      running[ch] = 1'b0;
      cev_expect[ch].delete();
      upd_expect[ch].delete();
    end
    foreach (lanes[index]) lanes[index].ch = -1;
    first = -1;
    foreach (lanes[index]) begin
      if (lanes[index].life < LIVES_PER_LANE) begin
        new_life(index);
        if (first < 0) first = index;
      end
    end
    start = lane_event(first);
    started_ch = int'(start.ch);
    expect_event(start, lanes[first].style);
    rst_n <= 1'b1;
    ev_valid <= 1'b1;
    ev <= start;
    fork
      begin
        do @(posedge clk); while (!ev_ready);
        ev_valid <= 1'b0;
      end
      begin
        bus.offer_now(1'b0, WIN_LOOP + REG_LOOP_LOST_MS, '0, 20, rsp);
        if (!rsp.valid || rsp.error || rsp.rdata !== model_regs.lost_ms)
          fail($sformatf("LOST_MS read in the first cycle after the reset: valid %0b error %0b data %h",
                         rsp.valid, rsp.error, rsp.rdata));
      end
    join
  endtask

  function automatic int outputs_owed();
    int owed;
    owed = 0;
    foreach (cev_expect[ch]) owed += cev_expect[ch].size() + upd_expect[ch].size();
    return owed;
  endfunction

  // Every register at its reset value, but the state of the channel started since
  task automatic check_reset_values(input int started_ch);
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      for (int k = 0; k < 9; k++)
        reg_expect(WIN_LOOP + REG_LOOP_PROFILE0 + 16'(profile * 'h40 + k * 4),
                   model_regs.profiles[profile].gains[k]);
    end
    reg_expect(WIN_LOOP + REG_LOOP_CN0_LOST, model_regs.cn0_lost);
    reg_expect(WIN_LOOP + REG_LOOP_LOST_MS, model_regs.lost_ms);
    reg_expect(WIN_LOOP + REG_LOOP_PLOCK, model_regs.plock);
    reg_expect(WIN_LOOP + REG_LOOP_CAL_BAND, '0);
    reg_expect(WIN_LOOP + REG_LOOP_FLOCK, model_regs.flock);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch == started_ch) continue;
      reg_expect(WIN_LOOP + REG_LOOP_CH0 + 16'(8 * ch), '0);
      reg_expect(WIN_LOOP + REG_LOOP_CH0 + 16'(8 * ch + 4), '0);
    end
  endtask

  initial begin
    int lives_done;
    int lane_index;
    int wait_cycles;
    event_t event_next;
    bit queues_empty;
    int resets_done;

    ev_valid = 1'b0;
    ev = '0;
    profile_in_use = '0;
    sym_valid = 1'b0;
    sym = '0;
    cal_active = '0;
    cal_first_odd = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      cal_start[band]  = '0;
      cal_end[band]    = '0;
      cal_epoch0[band] = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        cal_c1[band][slot] = '0;
        cal_c3[band][slot] = '0;
      end
    end
    model_regs = new();
    blank_stimulus = $test$plusargs("BLANK");
    foreach (running[ch]) running[ch] = 1'b0;
    foreach (lanes[index]) begin
      lanes[index].ch   = -1;
      lanes[index].life = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    random_profiles();
    foreach (lanes[index]) new_life(index);

    // Lanes take turns at random until each has run its lives. With +RESET_ONE a core reset of one
    // edge comes after a third and after two thirds of the lives, once outputs are owed.
    lives_done = 0;
    resets_done = 0;
    while (lives_done < LANES * LIVES_PER_LANE) begin
      if ($test$plusargs("RESET_ONE") && lives_done >= (resets_done + 1) * LANES * LIVES_PER_LANE / 3 &&
          outputs_owed() > 0) begin
        int started_ch;
        reset_one_edge(started_ch);
        check_reset_values(started_ch);
        random_profiles();
        resets_done++;
      end
      lane_index = $urandom_range(LANES - 1);
      if (lanes[lane_index].life >= LIVES_PER_LANE) continue;
      event_next = lane_event(lane_index);
      send_event(event_next, lanes[lane_index].style);
      if (event_next.kind == EV_STOP) begin
        lives_done++;
        lanes[lane_index].life++;
        if (lanes[lane_index].life < LIVES_PER_LANE) new_life(lane_index);
      end
    end

    // Drain
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      queues_empty = 1'b1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (cev_expect[ch].size() != 0 || upd_expect[ch].size() != 0) queues_empty = 1'b0;
      end
    end while (!queues_empty && wait_cycles < DRAIN_CYCLES);
    if (!queues_empty) fail("events or updates still missing after the drain");

    errors += jsh_check::errors;
    $display(
        "loop model: %0d dumps and %0d updates checked, %0d dumps in PLL, %0d exits from PLL, %0d with frequency lock, %0d in LOST, %0d with C/N0, %0d equal-power periods",
        dumps_checked, updates_checked, pll_seen, pll_left, freq_lock_seen, lost_seen, cn0_nonzero,
        equal_period_ends);
    if ($test$plusargs("RESET_ONE") && resets_done != 2) fail($sformatf("%0d resets of one edge", resets_done));
    if (pll_seen == 0 || pll_left == 0 || freq_lock_seen == 0 || lost_seen == 0 || cn0_nonzero == 0 ||
        equal_period_ends == 0 || updates_checked < 500) begin
      fail("too little exercise");
    end
    if (blank_stimulus) begin
      $display("blank counts: %0d none, %0d a few, %0d half, %0d over half, %0d first half, %0d second half, %0d whole epoch; %0d dumps and %0d latches blanked",
               blank_kinds[0], blank_kinds[1], blank_kinds[2], blank_kinds[3], blank_kinds[4],
               blank_kinds[5], blank_kinds[6], blanked_dumps, blanked_latches);
      foreach (blank_kinds[k]) if (blank_kinds[k] == 0) fail($sformatf("no dump of blank kind %0d", k));
      if (blanked_latches == 0) fail("no latch after a blanked dump");
    end
    if (errors == 0) begin
      $display("PASS: loop processor against the model");
      $finish;
    end else begin
      $display("FAIL: loop processor against the model with %0d errors", errors);
      $fatal(1, "loop model");
    end
  end

endmodule
