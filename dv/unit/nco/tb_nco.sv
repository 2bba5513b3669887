// Slot NCO bank testbench: word formulas, register map, locks, commits and lookups
`timescale 1ns / 1ps

module tb_nco;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int WORD_LATENCY_MAX = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;

  jsh_reg_if reg_bus (.clk(clk));
  logic sreq_valid;
  word_req_t sreq;
  logic sreq_ready;
  logic lupd_valid;
  nco_update_t lupd;
  logic lupd_ready;
  logic wrsp_valid;
  word_rsp_t wrsp;
  bias_req_t bias_req;
  bias_rsp_t bias_rsp;
  logic [NUM_BANDS-1:0] band_active;
  logic [NUM_BANDS-1:0][NUM_SLOTS-1:0] slot_in_use;
  logic [NUM_BANDS-1:0][TIC_NUM_W-1:0] tic_count;
  logic [NUM_BANDS-1:0] tic_enabled;
  logic irq_committed;

  jsh_nco_bank dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_reg_req           (reg_bus.req),
      .o_reg_rsp           (reg_bus.rsp),
      .i_sreq_valid        (sreq_valid),
      .i_sreq              (sreq),
      .o_sreq_ready        (sreq_ready),
      .i_lupd_valid        (lupd_valid),
      .i_lupd              (lupd),
      .o_lupd_ready        (lupd_ready),
      .o_wrsp_valid        (wrsp_valid),
      .o_wrsp              (wrsp),
      .i_bias_req          (bias_req),
      .o_bias_rsp          (bias_rsp),
      .i_band_active       (band_active),
      .i_slot_in_use       (slot_in_use),
      .i_tic_count         (tic_count),
      .i_tic_enabled       (tic_enabled),
      .i_cal_commit_valid  (1'b0),
      .i_cal_commit        ('0),
      .o_cal_commit_done   (),
      .o_cal_commit_result (),
      .o_slot_cfg          (),
      .o_irq_bias_committed(irq_committed)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Register model of each band
  typedef struct {
    logic [31:0] base;
    logic [31:0] spacing;
    logic [4:0] first_slot;
    logic [31:0] chip_rate;
    logic [31:0] ratio[NUM_SLOTS];
    logic [15:0] stage_code[NUM_SLOTS];
    logic [15:0] stage_carr[NUM_SLOTS];
  } band_model_t;

  typedef struct {
    longint unsigned tic;
    logic [15:0] code[NUM_SLOTS];
    logic [15:0] carr[NUM_SLOTS];
  } table_t;

  band_model_t bands[NUM_BANDS];
  table_t tables[NUM_BANDS][$];
  bit committed_once[NUM_BANDS];
  longint unsigned last_commit_tic[NUM_BANDS];
  bit pending_model[NUM_BANDS];
  int irq_expected = 0;
  int irq_seen = 0;

  function automatic void reset_model();
    for (int band = 0; band < NUM_BANDS; band++) begin
      table_t zero;
      bands[band].base = 0;
      bands[band].spacing = 0;
      bands[band].first_slot = 5'h19;
      bands[band].chip_rate = 0;
      zero.tic = 0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        bands[band].ratio[slot] = 0;
        bands[band].stage_code[slot] = 0;
        bands[band].stage_carr[slot] = 0;
        zero.code[slot] = 0;
        zero.carr[slot] = 0;
      end
      tables[band].delete();
      tables[band].push_back(zero);
      committed_once[band] = 0;
      pending_model[band] = 0;
    end
  endfunction

  // Word formulas
  function automatic word_rsp_t expected_words(word_src_e src, nco_update_t upd);
    word_rsp_t rsp;
    band_model_t model = bands[upd.band];
    longint slot_number = longint'($signed(model.first_slot)) + longint'(upd.slot);
    longint doppler = longint'($signed(upd.doppler));
    // A calibration start aids no code
    longint ratio = (src == WSRC_CAL) ? 0 : longint'(model.ratio[upd.slot]);
    longint product = doppler * ratio;
    longint aiding = product >>> RATIO_SHIFT;
    rsp.src = src;
    rsp.ch = upd.ch;
    rsp.gen = upd.gen;
    rsp.words.carr_word = 32'(longint'(model.base) + slot_number * longint'(model.spacing) + doppler);
    rsp.words.code_word = 32'(longint'(model.chip_rate) + aiding + longint'($signed(upd.code_corr)));
    rsp.doppler = upd.doppler;
    rsp.apply_block = upd.apply_block;
    rsp.stop = upd.stop;
    return rsp;
  endfunction

  // Register bus
  // Driven and sampled on the falling edge, away from the registers' updates
  jsh_reg_driver bus = new(reg_bus, WIN_NCO);

  task automatic band_access(bit write, int band, logic [8:0] offset, logic [31:0] wdata, output reg_rsp_t rsp);
    bus.access(write, REG_ADDR_W'(band) * NCO_BAND_STRIDE + REG_ADDR_W'(offset), wdata, rsp);
    if (!rsp.valid) fail("register access without response");
    repeat ($urandom_range(2)) @(posedge clk);
  endtask

  task automatic reg_write(int band, logic [8:0] offset, logic [31:0] wdata, cmd_result_e expect_code);
    reg_rsp_t rsp;
    band_access(1, band, offset, wdata, rsp);
    if (rsp.error) fail($sformatf("write of band %0d offset %h answered error", band, offset));
    if (expect_code == CMD_OK && rsp.refused) fail($sformatf("write of band %0d offset %h refused with %0d", band, offset, rsp.rdata[3:0]));
    if (expect_code != CMD_OK && (!rsp.refused || rsp.rdata[3:0] != expect_code)) begin
      fail($sformatf("write of band %0d offset %h: refused %0d code %0d, expected code %0d", band, offset, rsp.refused,
                     rsp.rdata[3:0], expect_code));
    end
  endtask

  task automatic reg_read_check(int band, logic [8:0] offset, logic [31:0] expect_data);
    reg_rsp_t rsp;
    band_access(0, band, offset, 0, rsp);
    if (rsp.error || rsp.refused) fail($sformatf("read of band %0d offset %h answered error", band, offset));
    else if (rsp.rdata !== expect_data) fail($sformatf("read of band %0d offset %h: %h, expected %h", band, offset, rsp.rdata, expect_data));
  endtask

  task automatic reg_expect_error(bit write, int band, logic [8:0] offset);
    reg_rsp_t rsp;
    band_access(write, band, offset, 32'hDEAD_BEEF, rsp);
    if (!rsp.error) fail($sformatf("access of band %0d offset %h not answered with an error", band, offset));
    if (rsp.rdata !== '0) fail($sformatf("error answer of band %0d offset %h carries data %h", band, offset, rsp.rdata));
    if (rsp.refused) fail($sformatf("error answer of band %0d offset %h also refused", band, offset));
  endtask

  // Model-side register writes
  task automatic write_table(int band, logic [8:0] offset, logic [31:0] value);
    bit locked_table = band_active[band];
    cmd_result_e code = CMD_OK;
    case (offset)
      REG_NCO_BASE[8:0], REG_NCO_SPACING[8:0], REG_NCO_FIRST_SLOT[8:0], REG_NCO_CHIP_RATE[8:0]:
      if (locked_table) code = CMD_WRITE_LOCKED;
      default: begin
        int slot = int'(offset[5:2]);
        if (offset[8:6] == 3'b001 && slot_in_use[band][slot]) code = CMD_WRITE_LOCKED;
        if ((offset[8:6] == 3'b010 || offset[8:6] == 3'b011) && pending_model[band]) code = CMD_WRITE_LOCKED;
      end
    endcase
    reg_write(band, offset, value, code);
    if (code != CMD_OK) return;
    case (offset)
      REG_NCO_BASE[8:0]: bands[band].base = value;
      REG_NCO_SPACING[8:0]: bands[band].spacing = value;
      REG_NCO_FIRST_SLOT[8:0]: bands[band].first_slot = value[4:0];
      REG_NCO_CHIP_RATE[8:0]: bands[band].chip_rate = value;
      default: begin
        int slot = int'(offset[5:2]);
        if (offset[8:6] == 3'b001) bands[band].ratio[slot] = value;
        if (offset[8:6] == 3'b010) bands[band].stage_code[slot] = value[15:0];
        if (offset[8:6] == 3'b011) bands[band].stage_carr[slot] = value[15:0];
      end
    endcase
  endtask

  function automatic cmd_result_e commit_result(int band, longint unsigned tic);
    if (tic > 64'hFFFF_FFFD) return CMD_BAD_ARG;
    if (committed_once[band] && longint'(tic_count[band]) <= last_commit_tic[band] + 1) return CMD_BUSY;
    if (!tic_enabled[band] || tic < longint'(tic_count[band])) return CMD_COMMIT_LATE;
    return CMD_OK;
  endfunction

  // Lookups pause around a commit, whose tables change before the model sees the response
  bit commit_in_flight = 0;

  task automatic commit(int band, longint unsigned tic);
    cmd_result_e code = commit_result(band, tic);
    commit_in_flight = 1;
    @(posedge clk);
    reg_write(band, REG_NCO_COMMIT[8:0], tic[31:0], code);
    if (code == CMD_OK) begin
      table_t entry;
      entry.tic = tic;
      entry.code = bands[band].stage_code;
      entry.carr = bands[band].stage_carr;
      tables[band].push_back(entry);
      committed_once[band] = 1;
      last_commit_tic[band] = tic;
      pending_model[band] = 1;
    end
    @(posedge clk);
    commit_in_flight = 0;
  endtask

  // Expected lookup: newest table whose TIC is at or below t
  function automatic bias_rsp_t expected_bias(int band, int slot, longint unsigned tic);
    bias_rsp_t rsp = '0;
    for (int k = tables[band].size() - 1; k >= 0; k--) begin
      if (tables[band][k].tic <= tic || k == 0) begin
        if (slot < NUM_SLOTS) begin
          rsp.code_bias = tables[band][k].code[slot];
          rsp.carr_bias = tables[band][k].carr[slot];
        end
        rsp.table_tic = tables[band][k].tic[31:0];
        return rsp;
      end
    end
    return rsp;
  endfunction

  // Lookups only reach back to the older of the two newest tables
  function automatic longint unsigned oldest_lookup(int band);
    int count = tables[band].size();
    return (count >= 2) ? tables[band][count-2].tic : 0;
  endfunction

  // Word traffic and its checker
  word_rsp_t expect_sched[$];
  word_rsp_t expect_loop[$];
  int words_checked = 0;
  int sched_valid_pct = 0;
  int loop_valid_pct = 0;
  bit traffic_on = 0;
  bit extreme_values = 0;

  word_src_e scheduler_sources[3] = '{WSRC_START, WSRC_HOST, WSRC_CAL};

  function automatic nco_update_t random_update();
    nco_update_t upd;
    upd.ch = ch_t'($urandom());
    upd.gen = gen_t'($urandom());
    upd.band = BAND_W'($urandom_range(NUM_BANDS - 1));
    upd.slot = slot_idx_t'($urandom_range(NUM_SLOTS - 1));
    upd.doppler = $urandom();
    upd.code_corr = $urandom();
    upd.apply_block = {$urandom(), $urandom()};
    upd.stop = $urandom_range(1);
    if (extreme_values) begin
      case ($urandom_range(3))
        0: upd.doppler = 32'h8000_0000;
        1: upd.doppler = 32'h7FFF_FFFF;
        2: upd.doppler = 32'hFFFF_FFFF;
        default: upd.doppler = 32'($signed($urandom_range(80000)) - 40000);
      endcase
    end
    return upd;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sreq_valid <= 1'b0;
      lupd_valid <= 1'b0;
    end else begin
      if (sreq_valid && sreq_ready) expect_sched.push_back(expected_words(sreq.src, sreq.upd));
      if (lupd_valid && lupd_ready) expect_loop.push_back(expected_words(WSRC_LOOP, lupd));
      if ((!sreq_valid || sreq_ready)) begin
        sreq_valid <= traffic_on && ($urandom_range(99) < sched_valid_pct);
        sreq.src <= scheduler_sources[$urandom_range(2)];
        sreq.upd <= random_update();
      end
      if ((!lupd_valid || lupd_ready)) begin
        lupd_valid <= traffic_on && ($urandom_range(99) < loop_valid_pct);
        lupd <= random_update();
      end
      if (wrsp_valid) begin
        word_rsp_t expect_rsp;
        if (wrsp.src == WSRC_LOOP) begin
          if (expect_loop.size() == 0) fail("loop word response without request");
          else expect_rsp = expect_loop.pop_front();
        end else begin
          if (expect_sched.size() == 0) fail("scheduler word response without request");
          else expect_rsp = expect_sched.pop_front();
        end
        if (wrsp !== expect_rsp) begin
          fail($sformatf("words src %0d ch %0d: carr %h code %h, expected carr %h code %h", wrsp.src, wrsp.ch,
                         wrsp.words.carr_word, wrsp.words.code_word, expect_rsp.words.carr_word,
                         expect_rsp.words.code_word));
        end
        words_checked++;
      end
    end
  end

  // Latency and fairness while both sources are busy
  int both_waiting = 0;
  bit both_last = 0;
  bit served_loop_last = 0;
  always @(posedge clk) begin
    if (rst_n && sreq_valid && lupd_valid) begin
      both_waiting++;
      if (!(sreq_ready ^ lupd_ready)) fail("not exactly one source served while both wait");
      if (both_last && lupd_ready == served_loop_last) fail("one source served twice while the other waited");
      served_loop_last <= lupd_ready;
    end
    both_last <= rst_n && sreq_valid && lupd_valid;
  end

  // Bias lookups every cycle, checked one cycle later
  bit lookup_on = 0;
  // The request is driven after one edge and its response is registered at the next
  bit lookup_pending[2] = '{0, 0};
  bias_rsp_t lookup_expect[2];
  int lookups_checked = 0;

  always @(posedge clk) begin
    if (rst_n && lookup_pending[1]) begin
      if (bias_rsp !== lookup_expect[1]) begin
        fail($sformatf("bias lookup: code %h carr %h tic %0d, expected code %h carr %h tic %0d", bias_rsp.code_bias,
                       bias_rsp.carr_bias, bias_rsp.table_tic, lookup_expect[1].code_bias, lookup_expect[1].carr_bias,
                       lookup_expect[1].table_tic));
      end
      lookups_checked++;
    end
    lookup_pending[1] <= lookup_pending[0];
    lookup_expect[1] <= lookup_expect[0];
    lookup_pending[0] <= 1'b0;
    if (rst_n && lookup_on && !commit_in_flight) begin
      automatic int band = $urandom_range(NUM_BANDS - 1);
      automatic int slot = $urandom_range(NUM_SLOTS - 1);
      automatic longint unsigned from = oldest_lookup(band);
      automatic longint unsigned tic = from + $urandom_range(40);
      bias_req.band <= BAND_W'(band);
      bias_req.slot <= slot_idx_t'(slot);
      bias_req.tic <= tic[31:0];
      lookup_expect[0] <= expected_bias(band, slot, tic);
      lookup_pending[0] <= 1'b1;
    end
  end

  // Commit interrupt: one pulse when TIC_COUNT passes the pending TIC
  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_committed) irq_seen++;
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (pending_model[band] && longint'(tic_count[band]) > last_commit_tic[band]) begin
          pending_model[band] = 0;
          irq_expected++;
        end
      end
    end
  end

  task automatic step_tic(int band, int steps);
    for (int step = 0; step < steps; step++) begin
      tic_count[band] <= tic_count[band] + 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge clk);
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    reg_bus.req <= '0;
    repeat (3) @(posedge clk);
    reset_model();
    rst_n <= 1'b1;
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it. A reset
  // of one cycle is low at exactly one clock edge.
  task automatic reset_in_traffic(int length);
    traffic_on = 1;
    sched_valid_pct = 80;
    loop_valid_pct = 80;
    repeat (50) @(posedge clk);
    traffic_on = 0;
    rst_n <= 1'b0;
    reg_bus.req <= '0;
    repeat (length) @(posedge clk);
    expect_sched.delete();
    expect_loop.delete();
    reset_model();
    rst_n <= 1'b1;
    reg_read_check(0, REG_NCO_FIRST_SLOT[8:0], 32'h19);
    reg_read_check(0, 9'h100, 0);
    phase_registers();
    phase_words(1000, 70, 70, 0);
  endtask

  // Phases
  task automatic phase_registers();
    // Reset values, then read back what was written
    for (int band = 0; band < NUM_BANDS; band++) begin
      reg_read_check(band, REG_NCO_FIRST_SLOT[8:0], 32'h19);
      reg_read_check(band, REG_NCO_BASE[8:0], 0);
      reg_read_check(band, REG_NCO_BIAS_STATUS[8:0], 0);
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      write_table(band, REG_NCO_BASE[8:0], $urandom());
      write_table(band, REG_NCO_SPACING[8:0], $urandom());
      write_table(band, REG_NCO_FIRST_SLOT[8:0], $urandom());
      write_table(band, REG_NCO_CHIP_RATE[8:0], $urandom());
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        write_table(band, 9'h040 + 9'(4 * slot), $urandom());
        write_table(band, 9'h080 + 9'(4 * slot), $urandom());
        write_table(band, 9'h0C0 + 9'(4 * slot), $urandom());
      end
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      reg_read_check(band, REG_NCO_BASE[8:0], bands[band].base);
      reg_read_check(band, REG_NCO_SPACING[8:0], bands[band].spacing);
      reg_read_check(band, REG_NCO_FIRST_SLOT[8:0], {27'b0, bands[band].first_slot});
      reg_read_check(band, REG_NCO_CHIP_RATE[8:0], bands[band].chip_rate);
      reg_read_check(band, REG_NCO_COMMIT[8:0], 0);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        reg_read_check(band, 9'h040 + 9'(4 * slot), bands[band].ratio[slot]);
        reg_read_check(band, 9'h080 + 9'(4 * slot), {16'b0, bands[band].stage_code[slot]});
        reg_read_check(band, 9'h0C0 + 9'(4 * slot), {16'b0, bands[band].stage_carr[slot]});
        reg_read_check(band, 9'h100 + 9'(4 * slot), 0);
        reg_read_check(band, 9'h140 + 9'(4 * slot), 0);
      end
    end

    // Holes, slots past 13, unaligned and missing bands
    reg_expect_error(0, 0, 9'h018);
    reg_expect_error(1, 0, 9'h03C);
    reg_expect_error(0, 0, 9'h078);
    reg_expect_error(0, 0, 9'h17C);
    reg_expect_error(0, 0, 9'h180);
    reg_expect_error(0, 0, 9'h1FC);
    reg_expect_error(1, 0, 9'h001);
    reg_expect_error(0, NUM_BANDS, 9'h000);
    reg_expect_error(1, 3, 9'h004);

    // Error reads next to live registers: a missing band over band 0's copy,
    // and unaligned offsets inside the ratio and bias groups
    reg_expect_error(0, NUM_BANDS, REG_NCO_CHIP_RATE[8:0]);
    reg_expect_error(0, NUM_BANDS, 9'h044);
    reg_expect_error(0, 0, 9'h042);
    reg_expect_error(0, 0, 9'h081);
    reg_expect_error(0, 0, 9'h0C3);
  endtask

  task automatic phase_locks();
    for (int band = 0; band < NUM_BANDS; band++) begin
      band_active[band] <= 1'b1;
      slot_in_use[band] <= NUM_SLOTS'(14'b00_0100_0001_0011);
      @(posedge clk);
      write_table(band, REG_NCO_BASE[8:0], $urandom());
      write_table(band, REG_NCO_SPACING[8:0], $urandom());
      write_table(band, REG_NCO_FIRST_SLOT[8:0], $urandom());
      write_table(band, REG_NCO_CHIP_RATE[8:0], $urandom());
      for (int slot = 0; slot < NUM_SLOTS; slot++) write_table(band, 9'h040 + 9'(4 * slot), $urandom());
      reg_read_check(band, REG_NCO_BASE[8:0], bands[band].base);
      for (int slot = 0; slot < NUM_SLOTS; slot++) reg_read_check(band, 9'h040 + 9'(4 * slot), bands[band].ratio[slot]);
      band_active[band] <= 1'b0;
      slot_in_use[band] <= '0;
      @(posedge clk);
    end
  endtask

  task automatic phase_words(int cycles, int sched_pct, int loop_pct, bit extremes);
    sched_valid_pct = sched_pct;
    loop_valid_pct = loop_pct;
    extreme_values = extremes;
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
    repeat (WORD_LATENCY_MAX) @(posedge clk);
    if (expect_sched.size() != 0 || expect_loop.size() != 0) fail("word responses missing");
  endtask

  task automatic phase_commits();
    for (int band = 0; band < NUM_BANDS; band++) begin
      tic_count[band] <= 10;
      tic_enabled[band] <= 1'b0;
    end
    @(posedge clk);
    lookup_on = 1;

    for (int band = 0; band < NUM_BANDS; band++) begin
      // Not enabled, then late, then accepted
      commit(band, 20);
      tic_enabled[band] <= 1'b1;
      @(posedge clk);
      commit(band, 9);
      commit(band, 64'hFFFF_FFFF);
      commit(band, 64'hFFFF_FFFE);
      commit(band, 10);

      // Pending: staged writes locked, second commit busy, status shows it
      write_table(band, 9'h080, $urandom());
      write_table(band, 9'h0C4, $urandom());
      reg_read_check(band, REG_NCO_BIAS_STATUS[8:0], {24'd10, 8'h01});
      reg_read_check(band, 9'h100, {16'b0, tables[band][1].code[0]});
      commit(band, 30);
      commit(band, 64'hFFFF_FFFF);

      // After TIC 10 passes the commit is in force, and busy until TIC 11 has passed
      step_tic(band, 1);
      reg_read_check(band, REG_NCO_BIAS_STATUS[8:0], 0);
      write_table(band, 9'h084, $urandom());
      commit(band, 13);
      step_tic(band, 1);
      commit(band, 13);
      commit(band, 12);

      // Commit exactly at TIC_COUNT, then random staged tables and commits
      for (int round = 0; round < 12; round++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if ($urandom_range(1)) write_table(band, 9'h080 + 9'(4 * slot), $urandom());
          if ($urandom_range(1)) write_table(band, 9'h0C0 + 9'(4 * slot), $urandom());
        end
        step_tic(band, $urandom_range(0, 3));
        commit(band, longint'(tic_count[band]) + $urandom_range(0, 3));
        repeat ($urandom_range(5, 30)) @(posedge clk);
      end
      step_tic(band, 6);
    end
    lookup_on = 0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    bus.sample_on_falling = 1;
    bus.timeout_cycles = 20;
    sreq = '0;
    lupd = '0;
    bias_req = '0;
    band_active = '0;
    slot_in_use = '0;
    tic_count = '0;
    tic_enabled = '0;
    do_reset();
    @(posedge clk);

    phase_registers();
    phase_words(3000, 60, 60, 0);
    phase_words(1000, 100, 100, 1);
    phase_locks();
    phase_words(1000, 30, 80, 0);
    phase_commits();

    reset_in_traffic(3);
    reset_in_traffic(1);

    if (irq_seen != irq_expected) fail($sformatf("%0d commit interrupts, expected %0d", irq_seen, irq_expected));
    if (irq_expected == 0) fail("no commit took effect");
    $display("nco: %0d words, %0d lookups, %0d commit interrupts, %0d cycles with both sources waiting", words_checked,
             lookups_checked, irq_seen, both_waiting);
    if (errors == 0) begin
      $display("PASS: nco bank");
      $finish;
    end else begin
      $display("FAIL: nco bank with %0d errors", errors);
      $fatal(1, "nco bank test failed");
    end
  end

endmodule
