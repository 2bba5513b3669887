// Slot NCO bank
//
// The bank holds the slot and bias tables of every band and forms the carrier
// and code words of the channels. Start words, host updates and loop updates
// share one word pipeline, which takes one request a cycle with the two sources
// served in turn. Slot tables are write-locked while channels use them, and the
// bias tables of each band sit in a jsh_bias_table, looked up by TIC number for
// the measurement unit.
module jsh_nco_bank
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // NCO register window
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Word requests
    input  logic        i_sreq_valid,
    input  word_req_t   i_sreq,
    output logic        o_sreq_ready,
    input  logic        i_lupd_valid,
    input  nco_update_t i_lupd,
    output logic        o_lupd_ready,
    output logic        o_wrsp_valid,
    output word_rsp_t   o_wrsp,

    // Bias lookup
    input  bias_req_t i_bias_req,
    output bias_rsp_t o_bias_rsp,

    // Locks and commit checks
    input logic [NUM_BANDS-1:0]                i_band_active,
    input logic [NUM_BANDS-1:0][NUM_SLOTS-1:0] i_slot_in_use,
    input logic [NUM_BANDS-1:0][TIC_NUM_W-1:0] i_tic_count,
    input logic [NUM_BANDS-1:0]                i_tic_enabled,

    // Calibration commit, held until answered in the next cycle
    input  logic        i_cal_commit_valid,
    input  cal_commit_t i_cal_commit,
    output logic        o_cal_commit_done,
    output cmd_result_e o_cal_commit_result,

    // Slot tables for the acquisition front and the calibration units
    output slot_cfg_t [NUM_BANDS-1:0] o_slot_cfg,

    output logic o_irq_bias_committed
);

  localparam int OFFSET_W = 9;
  localparam int BAND_SEL_W = 2;
  localparam int GROUP_MSB = 8;
  localparam int GROUP_LSB = 6;
  localparam logic [SLOT_NUM_W-1:0] FIRST_SLOT_RESET = SLOT_NUM_W'(-7);

  // TIC_COUNT never exceeds its largest value, so a commit above this one
  // would stay pending, or keep the next commit busy, until a core reset
  localparam logic [TIC_NUM_W-1:0] COMMIT_TIC_MAX = '1 - TIC_NUM_W'(2);

  typedef logic [OFFSET_W-1:0] offset_t;

  function automatic int band_index(input logic [BAND_W-1:0] band);
    return (NUM_BANDS > 1) ? int'(band) : 0;
  endfunction

  function automatic logic [RATIO_W-1:0] ratio_entry(input logic [RATIO_W-1:0] ratios[NUM_SLOTS],
                                                     input slot_idx_t slot);
    logic [RATIO_W-1:0] value;
    value = '0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (int'(slot) == index) value = ratios[index];
    end
    return value;
  endfunction

  function automatic logic slot_entry(input logic [NUM_SLOTS-1:0] flags, input slot_idx_t slot);
    logic value;
    value = 1'b0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (int'(slot) == index) value = flags[index];
    end
    return value;
  endfunction

  // Slot tables
  logic [FREQ_W-1:0] base_r[NUM_BANDS];
  logic [FREQ_W-1:0] spacing_r[NUM_BANDS];
  logic [SLOT_NUM_W-1:0] first_slot_r[NUM_BANDS];
  logic [FREQ_W-1:0] chip_rate_r[NUM_BANDS];
  logic [RATIO_W-1:0] ratio_r[NUM_BANDS][NUM_SLOTS];

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_slot_cfg
    assign o_slot_cfg[band] = '{
            base: base_r[band],
            spacing: spacing_r[band],
            first_slot: first_slot_r[band],
            chip_rate: chip_rate_r[band]
        };
  end

  // Register access
  logic take;
  logic [BAND_SEL_W-1:0] req_band;
  offset_t req_offset;
  logic [OFFSET_W-1:GROUP_LSB] req_group;
  slot_idx_t req_slot;
  logic [BAND_W-1:0] req_band_bit;
  logic req_band_ok;
  logic req_slot_ok;
  logic req_aligned;
  logic is_base;
  logic is_spacing;
  logic is_first_slot;
  logic is_chip_rate;
  logic is_status;
  logic is_commit;
  logic is_ratio;
  logic is_stage_code;
  logic is_stage_carr;
  logic is_act_code;
  logic is_act_carr;
  logic is_slot_group;
  logic mapped;
  logic table_locked;
  logic ratio_locked;
  logic stage_locked;
  logic commit_bad;
  logic commit_busy;
  logic commit_late;
  logic write_ok;
  logic [REG_DATA_W-1:0] read_data;
  cmd_result_e refusal;
  logic refused;

  logic rsp_valid_r;
  logic [REG_DATA_W-1:0] rsp_rdata_r;
  logic rsp_error_r;
  logic rsp_refused_r;

  // Bias tables
  logic [NUM_BANDS-1:0] bias_pending;
  logic [NUM_BANDS-1:0] bias_busy;
  logic [NUM_BANDS-1:0] bias_committed;
  logic [TIC_NUM_W-1:0] bias_newest_tic[NUM_BANDS];
  logic signed [BIAS_W-1:0] bias_stage_code[NUM_BANDS];
  logic signed [BIAS_W-1:0] bias_stage_carr[NUM_BANDS];
  logic signed [BIAS_W-1:0] bias_newest_code[NUM_BANDS];
  logic signed [BIAS_W-1:0] bias_newest_carr[NUM_BANDS];
  bias_rsp_t bias_lookup[NUM_BANDS];

  // Calibration commit, taken in a cycle without a host access
  logic cal_take;
  logic cal_busy;
  logic cal_late;
  logic cal_ok;
  logic cal_done_r;
  logic cal_seen_r;
  cal_commit_t cal_req_r;
  cmd_result_e cal_result_r;

  // Word pipeline input
  logic prio_loop_r;
  logic grant_sched;
  logic grant_loop;
  logic word_valid;
  word_src_e word_src;
  nco_update_t word_upd;
  logic signed [SLOT_NUM_W-1:0] word_first_slot;
  logic signed [SLOT_NUM_W:0] word_slot_num;
  logic [RATIO_W-1:0] word_ratio;

  // Decode
  assign take = i_reg_req.valid && !rsp_valid_r;
  assign req_band = i_reg_req.addr[OFFSET_W+:BAND_SEL_W];
  assign req_offset = i_reg_req.addr[OFFSET_W-1:0];
  assign req_group = req_offset[GROUP_MSB:GROUP_LSB];
  assign req_slot = req_offset[GROUP_LSB-1:2];
  assign req_band_ok = int'(req_band) < NUM_BANDS;
  assign req_band_bit = req_band[BAND_W-1:0];
  assign req_slot_ok = int'(req_slot) < NUM_SLOTS;
  assign req_aligned = (req_offset[1:0] == 2'b00);

  assign is_base = (req_offset == REG_NCO_BASE[OFFSET_W-1:0]);
  assign is_spacing = (req_offset == REG_NCO_SPACING[OFFSET_W-1:0]);
  assign is_first_slot = (req_offset == REG_NCO_FIRST_SLOT[OFFSET_W-1:0]);
  assign is_chip_rate = (req_offset == REG_NCO_CHIP_RATE[OFFSET_W-1:0]);
  assign is_status = (req_offset == REG_NCO_BIAS_STATUS[OFFSET_W-1:0]);
  assign is_commit = (req_offset == REG_NCO_COMMIT[OFFSET_W-1:0]);
  assign is_ratio = req_slot_ok && (req_group == REG_NCO_RATIO0[GROUP_MSB:GROUP_LSB]);
  assign is_stage_code = req_slot_ok && (req_group == REG_NCO_CODE_BIAS0[GROUP_MSB:GROUP_LSB]);
  assign is_stage_carr = req_slot_ok && (req_group == REG_NCO_CARR_BIAS0[GROUP_MSB:GROUP_LSB]);
  assign is_act_code = req_slot_ok && (req_group == REG_NCO_CODE_BIAS_ACT0[GROUP_MSB:GROUP_LSB]);
  assign is_act_carr = req_slot_ok && (req_group == REG_NCO_CARR_BIAS_ACT0[GROUP_MSB:GROUP_LSB]);
  assign is_slot_group = is_ratio || is_stage_code || is_stage_carr || is_act_code || is_act_carr;
  assign mapped = req_band_ok && req_aligned &&
      (is_base || is_spacing || is_first_slot || is_chip_rate || is_status || is_commit || is_slot_group);

  // Write checks
  always_comb begin
    table_locked = i_band_active[band_index(req_band_bit)];
    ratio_locked = slot_entry(i_slot_in_use[band_index(req_band_bit)], req_slot);
    stage_locked = bias_pending[band_index(req_band_bit)];
    commit_bad = i_reg_req.wdata > COMMIT_TIC_MAX;
    commit_busy = bias_busy[band_index(req_band_bit)];
    commit_late = !i_tic_enabled[band_index(req_band_bit)] ||
        (i_reg_req.wdata < i_tic_count[band_index(req_band_bit)]);

    refusal = CMD_OK;
    if (is_base || is_spacing || is_first_slot || is_chip_rate) begin
      if (table_locked) refusal = CMD_WRITE_LOCKED;
    end else if (is_ratio) begin
      if (ratio_locked) refusal = CMD_WRITE_LOCKED;
    end else if (is_stage_code || is_stage_carr) begin
      if (stage_locked) refusal = CMD_WRITE_LOCKED;
    end else if (is_commit) begin
      if (commit_bad) refusal = CMD_BAD_ARG;
      else if (commit_busy) refusal = CMD_BUSY;
      else if (commit_late) refusal = CMD_COMMIT_LATE;
    end
  end

  assign refused  = i_reg_req.write && mapped && (refusal != CMD_OK);
  assign write_ok = take && i_reg_req.write && mapped && (refusal == CMD_OK);

  // Read data
  always_comb begin
    read_data = '0;
    if (is_base) begin
      read_data = base_r[band_index(req_band_bit)];
    end else if (is_spacing) begin
      read_data = spacing_r[band_index(req_band_bit)];
    end else if (is_first_slot) begin
      read_data[SLOT_NUM_W-1:0] = first_slot_r[band_index(req_band_bit)];
    end else if (is_chip_rate) begin
      read_data = chip_rate_r[band_index(req_band_bit)];
    end else if (is_status) begin
      read_data[0] = bias_pending[band_index(req_band_bit)];
      if (bias_pending[band_index(req_band_bit)]) begin
        read_data[REG_DATA_W-1:8] = bias_newest_tic[band_index(req_band_bit)][REG_DATA_W-9:0];
      end
    end else if (is_ratio) begin
      read_data = ratio_entry(ratio_r[band_index(req_band_bit)], req_slot);
    end else if (is_stage_code) begin
      read_data[BIAS_W-1:0] = bias_stage_code[band_index(req_band_bit)];
    end else if (is_stage_carr) begin
      read_data[BIAS_W-1:0] = bias_stage_carr[band_index(req_band_bit)];
    end else if (is_act_code) begin
      read_data[BIAS_W-1:0] = bias_newest_code[band_index(req_band_bit)];
    end else if (is_act_carr) begin
      read_data[BIAS_W-1:0] = bias_newest_carr[band_index(req_band_bit)];
    end
  end

  // Response one cycle after the request is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      rsp_rdata_r   <= '0;
      rsp_error_r   <= 1'b0;
      rsp_refused_r <= 1'b0;
    end else begin
      rsp_valid_r <= take;
      if (take) begin
        rsp_error_r   <= !mapped;
        rsp_refused_r <= refused;
        if (!i_reg_req.write && mapped) begin
          rsp_rdata_r <= read_data;
        end else if (refused) begin
          rsp_rdata_r <= REG_DATA_W'(refusal);
        end else begin
          rsp_rdata_r <= '0;
        end
      end
    end
  end

  assign o_reg_rsp.valid   = rsp_valid_r;
  assign o_reg_rsp.rdata   = rsp_rdata_r;
  assign o_reg_rsp.error   = rsp_error_r;
  assign o_reg_rsp.refused = rsp_refused_r;

  // Slot table registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        base_r[band] <= '0;
        spacing_r[band] <= '0;
        first_slot_r[band] <= FIRST_SLOT_RESET;
        chip_rate_r[band] <= '0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          ratio_r[band][slot] <= '0;
        end
      end
    end else if (write_ok) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (int'(req_band) == band) begin
          if (is_base) base_r[band] <= i_reg_req.wdata;
          if (is_spacing) spacing_r[band] <= i_reg_req.wdata;
          if (is_first_slot) first_slot_r[band] <= i_reg_req.wdata[SLOT_NUM_W-1:0];
          if (is_chip_rate) chip_rate_r[band] <= i_reg_req.wdata;
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if (is_ratio && int'(req_slot) == slot) ratio_r[band][slot] <= i_reg_req.wdata;
          end
        end
      end
    end
  end

  // Calibration commit checks, as for a host commit
  // The request is registered first and judged in the next cycle. It stays
  // valid until done, and the sequencer's port select in front of the TIC
  // compare missed the clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_seen_r <= 1'b0;
    end else if (cal_take) begin
      cal_seen_r <= 1'b0;
    end else if (i_cal_commit_valid && !cal_done_r) begin
      cal_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cal_commit_valid && !cal_seen_r) begin
      cal_req_r <= i_cal_commit;
    end
  end

  always_comb begin
    cal_busy = bias_busy[band_index(cal_req_r.band)];
    cal_late = !i_tic_enabled[band_index(cal_req_r.band)] ||
        (cal_req_r.tic < i_tic_count[band_index(cal_req_r.band)]);
  end

  assign cal_take = cal_seen_r && !take && !cal_done_r && int'(cal_req_r.band) < NUM_BANDS;
  assign cal_ok   = cal_take && !cal_busy && !cal_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_done_r   <= 1'b0;
      cal_result_r <= CMD_OK;
    end else begin
      cal_done_r <= cal_take;
      if (cal_take) begin
        cal_result_r <= cal_busy ? CMD_BUSY : cal_late ? CMD_COMMIT_LATE : CMD_OK;
      end
    end
  end

  assign o_cal_commit_done   = cal_done_r;
  assign o_cal_commit_result = cal_result_r;

  // Bias tables and lookup
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_bias
    logic band_selected;
    logic cal_selected;

    assign band_selected = write_ok && (int'(req_band) == band);
    assign cal_selected  = cal_ok && (int'(cal_req_r.band) == band);

    jsh_bias_table u_table (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_stage_write  (band_selected && (is_stage_code || is_stage_carr)),
        .i_stage_carrier(is_stage_carr),
        .i_stage_slot   (req_slot),
        .i_stage_value  (i_reg_req.wdata[BIAS_W-1:0]),
        .i_commit       ((band_selected && is_commit) || cal_selected),
        .i_commit_tic   (cal_selected ? cal_req_r.tic : i_reg_req.wdata),
        .i_tic_count    (i_tic_count[band]),
        .i_load         (cal_selected),
        .i_load_code    (cal_req_r.code_bias),
        .i_load_carr    (cal_req_r.carr_bias),
        .o_pending      (bias_pending[band]),
        .o_busy         (bias_busy[band]),
        .o_newest_tic   (bias_newest_tic[band]),
        .o_committed    (bias_committed[band]),
        .i_read_slot    (req_slot),
        .o_stage_code   (bias_stage_code[band]),
        .o_stage_carr   (bias_stage_carr[band]),
        .o_newest_code  (bias_newest_code[band]),
        .o_newest_carr  (bias_newest_carr[band]),
        .i_lookup_slot  (i_bias_req.slot),
        .i_lookup_tic   (i_bias_req.tic),
        .o_lookup       (bias_lookup[band])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bias_rsp <= '0;
      o_irq_bias_committed <= 1'b0;
    end else begin
      o_bias_rsp <= bias_lookup[band_index(i_bias_req.band)];
      o_irq_bias_committed <= |bias_committed;
    end
  end

  // Word requests, sources served in turn
  assign grant_sched = i_sreq_valid && (!i_lupd_valid || !prio_loop_r);
  assign grant_loop = i_lupd_valid && !grant_sched;
  assign o_sreq_ready = grant_sched;
  assign o_lupd_ready = grant_loop;
  assign word_valid = grant_sched || grant_loop;
  assign word_src = grant_sched ? i_sreq.src : WSRC_LOOP;
  assign word_upd = grant_sched ? i_sreq.upd : i_lupd;
  assign word_first_slot = first_slot_r[band_index(word_upd.band)];
  assign word_slot_num = $signed(word_first_slot) + $signed({2'b00, word_upd.slot});
  assign word_ratio = (word_src == WSRC_CAL) ? '0 :
      ratio_entry(ratio_r[band_index(word_upd.band)], word_upd.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_loop_r <= 1'b0;
    end else if (i_sreq_valid && i_lupd_valid) begin
      prio_loop_r <= grant_sched;
    end
  end

  jsh_nco_words u_words (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (word_valid),
      .i_src        (word_src),
      .i_ch         (word_upd.ch),
      .i_gen        (word_upd.gen),
      .i_doppler    (word_upd.doppler),
      .i_code_corr  (word_upd.code_corr),
      .i_apply_block(word_upd.apply_block),
      .i_stop       (word_upd.stop),
      .i_base       (base_r[band_index(word_upd.band)]),
      .i_spacing    (spacing_r[band_index(word_upd.band)]),
      .i_slot_num   (word_slot_num),
      .i_chip_rate  (chip_rate_r[band_index(word_upd.band)]),
      .i_ratio      (word_ratio),
      .o_valid      (o_wrsp_valid),
      .o_rsp        (o_wrsp)
  );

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
  assert property (p_rsp_pulse)
  else $error("NCO register response longer than one cycle");

  // Valid drops for a cycle after each response, or a held request looks new
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  property p_one_grant;
    @(posedge i_clk) disable iff (!reset_done) !(grant_sched && grant_loop);
  endproperty
  a_one_grant :
  assert property (p_one_grant)
  else $error("both word sources granted");

  property p_sreq_stable;
    @(posedge i_clk) disable iff (!past_valid) i_sreq_valid && !o_sreq_ready |=> i_sreq_valid && $stable(
        i_sreq
    );
  endproperty
  a_sreq_stable :
  assert property (p_sreq_stable)
  else $error("scheduler word request changed before it was taken");

  property p_cal_commit_held;
    @(posedge i_clk) disable iff (!past_valid) cal_take |=> i_cal_commit_valid && $stable(
        i_cal_commit
    );
  endproperty
  a_cal_commit_held :
  assert property (p_cal_commit_held)
  else $error("calibration commit dropped before its answer");

  property p_cal_commit_alone;
    @(posedge i_clk) disable iff (!reset_done) cal_take |-> !take;
  endproperty
  a_cal_commit_alone :
  assert property (p_cal_commit_alone)
  else $error("calibration commit taken with a host access");

  property p_lupd_stable;
    @(posedge i_clk) disable iff (!past_valid) i_lupd_valid && !o_lupd_ready |=> i_lupd_valid && $stable(
        i_lupd
    );
  endproperty
  a_lupd_stable :
  assert property (p_lupd_stable)
  else $error("loop update changed before it was taken");

  property p_sources_alternate;
    @(posedge i_clk) disable iff (!past_valid)
      i_sreq_valid && i_lupd_valid ##1 i_sreq_valid && i_lupd_valid |-> grant_loop != $past(
        grant_loop
    );
  endproperty
  a_sources_alternate :
  assert property (p_sources_alternate)
  else $error("word source served twice while the other waited");

  a_commit_reachable :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      write_ok && is_commit |-> i_reg_req.wdata <= COMMIT_TIC_MAX);
`endif

endmodule
