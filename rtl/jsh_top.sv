// Jinsha-GNSS baseband top level
module jsh_top
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC and calibration DAC, per band
    input  logic [NUM_BANDS-1:0]            i_adc_clk,
    input  logic [NUM_BANDS-1:0]            i_adc_rst_n,
    input  logic [NUM_BANDS-1:0]            i_adc_valid,
    input  logic [NUM_BANDS-1:0][ADC_W-1:0] i_adc_i,
    input  logic [NUM_BANDS-1:0][ADC_W-1:0] i_adc_q,
    output logic [NUM_BANDS-1:0][DAC_W-1:0] o_dac_i,
    output logic [NUM_BANDS-1:0][DAC_W-1:0] o_dac_q,

    // AXI4-Lite register slave
    input  logic [  REG_ADDR_W-1:0] i_axil_awaddr,
    input  logic                    i_axil_awvalid,
    output logic                    o_axil_awready,
    input  logic [  REG_DATA_W-1:0] i_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] i_axil_wstrb,
    input  logic                    i_axil_wvalid,
    output logic                    o_axil_wready,
    output logic [             1:0] o_axil_bresp,
    output logic                    o_axil_bvalid,
    input  logic                    i_axil_bready,
    input  logic [  REG_ADDR_W-1:0] i_axil_araddr,
    input  logic                    i_axil_arvalid,
    output logic                    o_axil_arready,
    output logic [  REG_DATA_W-1:0] o_axil_rdata,
    output logic [             1:0] o_axil_rresp,
    output logic                    o_axil_rvalid,
    input  logic                    i_axil_rready,

    // AXI4 master to system memory
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready,

    output logic o_irq
);

  // Register bus
  reg_req_t [NUM_REG_UNITS-1:0] reg_req;
  reg_rsp_t [NUM_REG_UNITS-1:0] reg_rsp;
  logic [NUM_IRQ-1:0] irq_set;

  // Sample input
  block_t [NUM_BANDS-1:0] writer_block;
  sidx_t [NUM_BANDS-1:0] sample_index;
  logic [NUM_BANDS-1:0][7:0] timebase_gen;
  logic [NUM_BANDS-1:0] input_lost;
  logic [NUM_BANDS-1:0] timebase_irq;
  logic [NUM_BANDS-1:0] adc_in_reset;
  logic [NUM_BANDS-1:0] marker_valid;
  sidx_t [NUM_BANDS-1:0] marker_index;
  logic [NUM_BANDS-1:0][NUM_LANES-1:0] ring_rd_valid;
  logic [NUM_BANDS-1:0][NUM_LANES-1:0][$clog2(RING_WORDS)-1:0] ring_rd_addr;
  logic [NUM_BANDS-1:0][NUM_LANES-1:0] ring_rd_ready;
  logic [NUM_BANDS-1:0][NUM_LANES-1:0] ring_rd_data_valid;
  logic [NUM_BANDS-1:0][NUM_LANES-1:0][RING_WORD_W-1:0] ring_rd_data;
  logic [NUM_BANDS-1:0] tap_valid;
  sample_t [NUM_BANDS-1:0] tap_sample;
  sidx_t [NUM_BANDS-1:0] tap_index;
  logic [NUM_BANDS-1:0] tap_notched;
  logic [NUM_BANDS-1:0] notch_irq;

  // Pulse blanker flags
  logic [NUM_BANDS-1:0][NUM_LANES-1:0][SAMPLES_PER_WORD-1:0] rd_flags;
  logic [NUM_BANDS-1:0] tap_flag;
  logic [NUM_BANDS-1:0] blank_irq;

  // Calibration
  logic [NUM_BANDS-1:0] cal_marker;
  logic [NUM_BANDS-1:0] cal_active_bits;
  sidx_t cal_start[NUM_BANDS];
  sidx_t cal_end[NUM_BANDS];
  logic [NUM_BANDS-1:0] gen_enable;
  logic [NUM_BANDS-1:0][NUM_SLOTS-1:0][FREQ_W-1:0] gen_words;
  logic [NUM_BANDS-1:0][FREQ_W-1:0] gen_chip_rate;
  logic [NUM_BANDS-1:0][NUM_SLOTS-1:0][3:0] gen_batch;
  logic [NUM_BANDS-1:0][7:0] gen_window;
  logic [NUM_BANDS-1:0][3:0] gen_batches;
  logic [NUM_BANDS-1:0] gen_running;
  logic [NUM_BANDS-1:0] gen_ready;
  logic cal_cmd_valid;
  cal_cmd_t cal_cmd;
  logic cal_cmd_done;
  cmd_result_e cal_cmd_result;
  logic cal_query_valid;
  cal_query_t cal_query;
  logic cal_query_done;
  logic cal_query_idle;
  logic cal_query_admit;
  logic cal_commit_valid;
  cal_commit_t cal_commit;
  logic cal_commit_done;
  cmd_result_e cal_commit_result;
  logic cal_stop_valid;
  logic cal_irq_done;
  logic cal_irq_abort;

  // Scheduler and lanes
  logic [NUM_LANES-1:0] disp_valid;
  dispatch_t [NUM_LANES-1:0] disp;
  logic [NUM_LANES-1:0] disp_ready;
  logic [NUM_LANES-1:0] wb_valid;
  writeback_t [NUM_LANES-1:0] wb;
  logic [NUM_LANES-1:0] wb_ready;
  logic [UPDATE_DELAY_W-1:0] update_delay;
  logic [NUM_BANDS-1:0] band_active;
  logic [NUM_BANDS-1:0][NUM_SLOTS-1:0] slot_in_use;
  logic [NUM_PROFILES-1:0] profile_in_use;
  logic sched_irq_refused;
  logic sched_irq_error_stop;

  // Events
  logic [NUM_LANES:0] src_valid;
  event_t [NUM_LANES:0] src_event;
  logic [NUM_LANES:0] src_ready;
  logic ev_valid;
  event_t ev;
  logic ev_ready;
  // Event FIFO level, kept for debug visibility in simulation
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2((NUM_CHANNELS > 16) ? 128 : 32):0] event_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cev_valid;
  chain_event_t cev;
  logic cev_ready;
  logic mtm_cev_valid;
  chain_event_t mtm_cev;
  logic mtm_cev_ready;
  logic sym_valid;
  sym_switch_t sym;
  logic mtm_irq_overflow;

  // NCO bank
  logic wreq_valid;
  word_req_t wreq;
  logic wreq_ready;
  logic wrsp_valid;
  word_rsp_t wrsp;
  logic lupd_valid;
  nco_update_t lupd;
  logic lupd_ready;
  bias_req_t bias_req;
  bias_rsp_t bias_rsp;
  logic nco_irq_committed;
  slot_cfg_t [NUM_BANDS-1:0] slot_cfg;

  // Measurement
  tic_next_t [NUM_BANDS-1:0] tic_next;
  logic [NUM_BANDS-1:0][TIC_NUM_W-1:0] tic_count;
  logic [NUM_BANDS-1:0] tic_enabled;
  logic released_valid;
  ch_t released_ch;
  logic meas_irq_drop;
  logic meas_irq_axi_error;
  logic meas_irq_threshold;

  // AXI master sources
  logic [NUM_WR_SOURCES-1:0] src_aw_valid;
  axi_req_t [NUM_WR_SOURCES-1:0] src_aw;
  logic [NUM_WR_SOURCES-1:0] src_aw_ready;
  logic [NUM_WR_SOURCES-1:0] src_w_valid;
  logic [NUM_WR_SOURCES-1:0][AXI_DATA_W-1:0] src_w_data;
  logic [NUM_WR_SOURCES-1:0] src_w_last;
  logic [NUM_WR_SOURCES-1:0] src_w_ready;
  logic [NUM_WR_SOURCES-1:0] src_b_valid;
  logic [NUM_WR_SOURCES-1:0][1:0] src_b_resp;
  logic rd_ar_valid;
  axi_req_t rd_ar;
  logic rd_ar_ready;
  logic rd_r_valid;
  logic [AXI_DATA_W-1:0] rd_r_data;
  logic rd_r_last;
  logic [1:0] rd_r_resp;
  logic rd_r_ready;

  // Acquisition
  logic acq_irq_done;
  logic acq_irq_error;
  logic corr_start;
  acq_search_cfg_t corr_cfg;
  logic corr_done;
  logic corr_error;
  logic slot_valid;
  acq_slot_t offered_slot;
  logic slot_ready;
  logic slot_release;
  logic bb_req_valid;
  acq_bb_req_t bb_req;
  logic bb_req_ready;
  logic bb_valid;
  bb_sample_t bb_sample;
  logic bb_last;

  // Host interface
  jsh_host_regs u_host_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .o_axil_bresp  (o_axil_bresp),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_req         (reg_req),
      .i_rsp         (reg_rsp),
      .i_irq_set     (irq_set),
      .o_irq         (o_irq)
  );

  // Interrupt sources
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CMD_REFUSED] = sched_irq_refused;
    irq_set[IRQ_CH_ERROR_STOP] = sched_irq_error_stop;
    irq_set[IRQ_TIMEBASE_B0] = timebase_irq[0];
    irq_set[IRQ_REC_DROP] = meas_irq_drop;
    irq_set[IRQ_REC_AXI_ERROR] = meas_irq_axi_error;
    irq_set[IRQ_REC_THRESHOLD] = meas_irq_threshold;
    irq_set[IRQ_SYMBOL_OVERFLOW] = mtm_irq_overflow;
    irq_set[IRQ_BIAS_COMMITTED] = nco_irq_committed;
    irq_set[IRQ_ACQ_DONE] = acq_irq_done;
    irq_set[IRQ_ACQ_ERROR] = acq_irq_error;
    irq_set[IRQ_CAL_DONE] = cal_irq_done;
    irq_set[IRQ_CAL_ABORT] = cal_irq_abort;
    irq_set[IRQ_NOTCH_B0] = notch_irq[0];
    irq_set[IRQ_BLANK_B0] = blank_irq[0];
    if (NUM_BANDS > 1) begin
      irq_set[IRQ_TIMEBASE_B1] = timebase_irq[NUM_BANDS-1];
      irq_set[IRQ_NOTCH_B1] = notch_irq[NUM_BANDS-1];
      irq_set[IRQ_BLANK_B1] = blank_irq[NUM_BANDS-1];
    end
  end

  // Sample input per band
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_band
    jsh_sample_in #(
        .BAND(band)
    ) u_sample_in (
        .i_adc_clk      (i_adc_clk[band]),
        .i_adc_rst_n    (i_adc_rst_n[band]),
        .i_adc_valid    (i_adc_valid[band]),
        .i_adc_i        (i_adc_i[band]),
        .i_adc_q        (i_adc_q[band]),
        .i_cal_marker   (cal_marker[band]),
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_reg_req      (reg_req[RU_INPUT0+band]),
        .o_reg_rsp      (reg_rsp[RU_INPUT0+band]),
        .i_rd_valid     (ring_rd_valid[band]),
        .i_rd_addr      (ring_rd_addr[band]),
        .o_rd_ready     (ring_rd_ready[band]),
        .o_rd_data_valid(ring_rd_data_valid[band]),
        .o_rd_data      (ring_rd_data[band]),
        .o_rd_flags     (rd_flags[band]),
        .o_writer_block (writer_block[band]),
        .o_sample_index (sample_index[band]),
        .o_timebase_gen (timebase_gen[band]),
        .o_input_lost   (input_lost[band]),
        .o_timebase_irq (timebase_irq[band]),
        .o_adc_in_reset (adc_in_reset[band]),
        .o_tap_valid    (tap_valid[band]),
        .o_tap_sample   (tap_sample[band]),
        .o_tap_index    (tap_index[band]),
        .o_tap_flag     (tap_flag[band]),
        .o_marker_valid (marker_valid[band]),
        .o_marker_index (marker_index[band]),
        .i_cal_active   (cal_active_bits[band]),
        .i_cal_start    (cal_start[band]),
        .i_cal_end      (cal_end[band]),
        .o_notch_irq    (notch_irq[band]),
        .o_tap_notched  (tap_notched[band]),
        .o_blank_irq    (blank_irq[band])
    );

    // Calibration generator
    jsh_cal_gen u_cal_gen (
        .i_adc_clk   (i_adc_clk[band]),
        .i_adc_rst_n (i_adc_rst_n[band]),
        .i_adc_valid (i_adc_valid[band]),
        .o_dac_i     (o_dac_i[band]),
        .o_dac_q     (o_dac_q[band]),
        .o_marker    (cal_marker[band]),
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (gen_enable[band]),
        .i_carr_words(gen_words[band]),
        .i_chip_rate (gen_chip_rate[band]),
        .i_batch     (gen_batch[band]),
        .i_window    (gen_window[band]),
        .i_batches   (gen_batches[band]),
        .o_running   (gen_running[band]),
        .o_ready     (gen_ready[band])
    );
  end

  // The host answers SLVERR for band 1 on the small build, so its request is never read
  if (NUM_BANDS < MAX_BANDS) begin : g_no_band1
    /* verilator lint_off UNUSEDSIGNAL */
    reg_req_t unused_req;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_req = reg_req[RU_INPUT1];
    assign reg_rsp[RU_INPUT1] = '0;
  end

  // Lane scheduler
  block_t     sched_writer_block  [   NUM_BANDS];
  logic       sched_input_lost    [   NUM_BANDS];
  logic       sched_disp_valid    [   NUM_LANES];
  dispatch_t  sched_disp          [   NUM_LANES];
  logic       sched_disp_ready    [   NUM_LANES];
  logic       sched_wb_valid      [   NUM_LANES];
  writeback_t sched_wb            [   NUM_LANES];
  logic       sched_wb_ready      [   NUM_LANES];
  logic       sched_band_active   [   NUM_BANDS];
  logic       sched_slot_in_use   [   NUM_BANDS] [NUM_SLOTS];
  logic       sched_profile_in_use[NUM_PROFILES];

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_sched_band
    assign sched_writer_block[band] = writer_block[band];
    assign sched_input_lost[band] = input_lost[band];
    assign band_active[band] = sched_band_active[band];
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      assign slot_in_use[band][slot] = sched_slot_in_use[band][slot];
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_sched_lane
    assign disp_valid[lane] = sched_disp_valid[lane];
    assign disp[lane] = sched_disp[lane];
    assign sched_disp_ready[lane] = disp_ready[lane];
    assign sched_wb_valid[lane] = wb_valid[lane];
    assign sched_wb[lane] = wb[lane];
    assign wb_ready[lane] = sched_wb_ready[lane];
  end

  for (genvar profile = 0; profile < NUM_PROFILES; profile++) begin : g_sched_profile
    assign profile_in_use[profile] = sched_profile_in_use[profile];
  end

  jsh_lane_sched u_lane_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_reg_req        (reg_req[RU_SCHED]),
      .o_reg_rsp        (reg_rsp[RU_SCHED]),
      .i_writer_block   (sched_writer_block),
      .i_input_lost     (sched_input_lost),
      .o_disp_valid     (sched_disp_valid),
      .o_disp           (sched_disp),
      .i_disp_ready     (sched_disp_ready),
      .i_wb_valid       (sched_wb_valid),
      .i_wb             (sched_wb),
      .o_wb_ready       (sched_wb_ready),
      .o_ev_valid       (src_valid[0]),
      .o_ev             (src_event[0]),
      .i_ev_ready       (src_ready[0]),
      .o_wreq_valid     (wreq_valid),
      .o_wreq           (wreq),
      .i_wreq_ready     (wreq_ready),
      .i_wrsp_valid     (wrsp_valid),
      .i_wrsp           (wrsp),
      .i_released_valid (released_valid),
      .i_released_ch    (released_ch),
      .i_cal_cmd_valid  (cal_cmd_valid),
      .i_cal_cmd        (cal_cmd),
      .o_cal_cmd_done   (cal_cmd_done),
      .o_cal_cmd_result (cal_cmd_result),
      .i_cal_query_valid(cal_query_valid),
      .i_cal_query      (cal_query),
      .o_cal_query_done (cal_query_done),
      .o_cal_query_idle (cal_query_idle),
      .o_cal_query_admit(cal_query_admit),
      .o_band_active    (sched_band_active),
      .o_slot_in_use    (sched_slot_in_use),
      .o_profile_in_use (sched_profile_in_use),
      .o_update_delay   (update_delay),
      .o_irq_cmd_refused(sched_irq_refused),
      .o_irq_error_stop (sched_irq_error_stop)
  );

  // Correlator lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [NUM_BANDS-1:0]                         lane_rd_valid;
    logic [NUM_BANDS-1:0][$clog2(RING_WORDS)-1:0] lane_rd_addr;
    logic [NUM_BANDS-1:0]                         lane_rd_ready;
    logic [NUM_BANDS-1:0]                         lane_rd_data_valid;
    logic [NUM_BANDS-1:0][       RING_WORD_W-1:0] lane_rd_data;
    logic [NUM_BANDS-1:0][  SAMPLES_PER_WORD-1:0] lane_rd_flags;

    for (genvar band = 0; band < NUM_BANDS; band++) begin : g_ring_port
      assign ring_rd_valid[band][lane] = lane_rd_valid[band];
      assign ring_rd_addr[band][lane] = lane_rd_addr[band];
      assign lane_rd_ready[band] = ring_rd_ready[band][lane];
      assign lane_rd_data_valid[band] = ring_rd_data_valid[band][lane];
      assign lane_rd_data[band] = ring_rd_data[band][lane];
      assign lane_rd_flags[band] = rd_flags[band][lane];
    end

    jsh_corr_lane #(
        .LANE(lane)
    ) u_corr_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_disp_valid   (disp_valid[lane]),
        .i_disp         (disp[lane]),
        .o_disp_ready   (disp_ready[lane]),
        .o_wb_valid     (wb_valid[lane]),
        .o_wb           (wb[lane]),
        .i_wb_ready     (wb_ready[lane]),
        .o_rd_valid     (lane_rd_valid),
        .o_rd_addr      (lane_rd_addr),
        .i_rd_ready     (lane_rd_ready),
        .i_rd_data_valid(lane_rd_data_valid),
        .i_rd_data      (lane_rd_data),
        .i_rd_flags     (lane_rd_flags),
        .i_writer_block (writer_block),
        .i_tic_next     (tic_next),
        .i_update_delay (update_delay),
        .o_ev_valid     (src_valid[lane+1]),
        .o_ev           (src_event[lane+1]),
        .i_ev_ready     (src_ready[lane+1])
    );
  end

  // Event FIFO
  jsh_event_merge u_event_merge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(src_valid),
      .i_src_event(src_event),
      .o_src_ready(src_ready),
      .o_ev_valid (ev_valid),
      .o_ev       (ev),
      .i_ev_ready (ev_ready),
      .o_level    (event_level)
  );

  // Slot NCO bank
  jsh_nco_bank u_nco_bank (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_reg_req           (reg_req[RU_NCO]),
      .o_reg_rsp           (reg_rsp[RU_NCO]),
      .i_sreq_valid        (wreq_valid),
      .i_sreq              (wreq),
      .o_sreq_ready        (wreq_ready),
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
      .i_cal_commit_valid  (cal_commit_valid),
      .i_cal_commit        (cal_commit),
      .o_cal_commit_done   (cal_commit_done),
      .o_cal_commit_result (cal_commit_result),
      .o_slot_cfg          (slot_cfg),
      .o_irq_bias_committed(nco_irq_committed)
  );

  // Calibration sequencer
  logic        [          3:0] cal_epoch0      [NUM_BANDS];
  logic        [NUM_BANDS-1:0] cal_first_odd;
  cal_coef_t                   cal_c1          [NUM_BANDS] [NUM_SLOTS];
  cal_coef_t                   cal_c3          [NUM_BANDS] [NUM_SLOTS];
  logic                        cal_valid;
  cal_result_t                 cal_result;
  block_t                      cal_writer_block[NUM_BANDS];
  sidx_t                       cal_sample_index[NUM_BANDS];
  sidx_t                       cal_marker_index[NUM_BANDS];

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_cal_band
    assign cal_writer_block[band] = writer_block[band];
    assign cal_sample_index[band] = sample_index[band];
    assign cal_marker_index[band] = marker_index[band];
  end

  // Stops leave the scheduler on the event source 0 of the merge
  assign cal_stop_valid = src_valid[0] && src_ready[0] && src_event[0].kind == EV_STOP;

  jsh_cal_seq u_cal_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg_req      (reg_req[RU_CAL]),
      .o_reg_rsp      (reg_rsp[RU_CAL]),
      .i_slot_cfg     (slot_cfg),
      .i_writer_block (cal_writer_block),
      .i_sample_index (cal_sample_index),
      .i_marker_valid (marker_valid),
      .i_marker_index (cal_marker_index),
      .i_input_lost   (input_lost),
      .i_adc_in_reset (adc_in_reset),
      .i_tic_count    (tic_count),
      .i_tic_enabled  (tic_enabled),
      .i_stop_valid   (cal_stop_valid),
      .i_stop_ch      (src_event[0].ch),
      .i_stop_reason  (src_event[0].reason),
      .o_cmd_valid    (cal_cmd_valid),
      .o_cmd          (cal_cmd),
      .i_cmd_done     (cal_cmd_done),
      .i_cmd_result   (cal_cmd_result),
      .o_query_valid  (cal_query_valid),
      .o_query        (cal_query),
      .i_query_done   (cal_query_done),
      .i_query_idle   (cal_query_idle),
      .i_query_admit  (cal_query_admit),
      .o_commit_valid (cal_commit_valid),
      .o_commit       (cal_commit),
      .i_commit_done  (cal_commit_done),
      .i_commit_result(cal_commit_result),
      .i_result_valid (cal_valid),
      .i_result       (cal_result),
      .o_cal_active   (cal_active_bits),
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
      .o_irq_done     (cal_irq_done),
      .o_irq_abort    (cal_irq_abort)
  );

  // Loop processor
  jsh_loop_proc u_loop_proc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_req       (reg_req[RU_LOOP]),
      .o_reg_rsp       (reg_rsp[RU_LOOP]),
      .i_ev_valid      (ev_valid),
      .i_ev            (ev),
      .o_ev_ready      (ev_ready),
      .o_cev_valid     (cev_valid),
      .o_cev           (cev),
      .i_cev_ready     (cev_ready),
      .o_upd_valid     (lupd_valid),
      .o_upd           (lupd),
      .i_upd_ready     (lupd_ready),
      .i_profile_in_use(profile_in_use),
      .i_sym_valid     (sym_valid),
      .i_sym           (sym),
      .i_cal_active    (cal_active_bits),
      .i_cal_start     (cal_start),
      .i_cal_end       (cal_end),
      .i_cal_epoch0    (cal_epoch0),
      .i_cal_first_odd (cal_first_odd),
      .i_cal_c1        (cal_c1),
      .i_cal_c3        (cal_c3),
      .o_cal_valid     (cal_valid),
      .o_cal_result    (cal_result)
  );

  // Meander and time mark
  jsh_meander u_meander (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (reg_req[RU_MTM]),
      .o_reg_rsp     (reg_rsp[RU_MTM]),
      .i_cev_valid   (cev_valid),
      .i_cev         (cev),
      .o_cev_ready   (cev_ready),
      .o_cev_valid   (mtm_cev_valid),
      .o_cev         (mtm_cev),
      .i_cev_ready   (mtm_cev_ready),
      .o_sym_valid   (sym_valid),
      .o_sym         (sym),
      .o_irq_overflow(mtm_irq_overflow)
  );

  // Measurement and records
  jsh_meas u_meas (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reg_req          (reg_req[RU_MEAS]),
      .o_reg_rsp          (reg_rsp[RU_MEAS]),
      .i_cev_valid        (mtm_cev_valid),
      .i_cev              (mtm_cev),
      .o_cev_ready        (mtm_cev_ready),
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
      .o_aw_valid         (src_aw_valid[WR_SRC_RECORD]),
      .o_aw               (src_aw[WR_SRC_RECORD]),
      .i_aw_ready         (src_aw_ready[WR_SRC_RECORD]),
      .o_w_valid          (src_w_valid[WR_SRC_RECORD]),
      .o_w_data           (src_w_data[WR_SRC_RECORD]),
      .o_w_last           (src_w_last[WR_SRC_RECORD]),
      .i_w_ready          (src_w_ready[WR_SRC_RECORD]),
      .i_b_valid          (src_b_valid[WR_SRC_RECORD]),
      .i_b_resp           (src_b_resp[WR_SRC_RECORD]),
      .o_irq_rec_drop     (meas_irq_drop),
      .o_irq_rec_axi_error(meas_irq_axi_error),
      .o_irq_rec_threshold(meas_irq_threshold)
  );

  // Acquisition front
  jsh_acq_front u_acq_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (reg_req[RU_ACQ]),
      .o_reg_rsp     (reg_rsp[RU_ACQ]),
      .i_tap_valid   (tap_valid),
      .i_tap_sample  (tap_sample),
      .i_tap_flag    (tap_flag),
      .i_tap_index   (tap_index),
      .i_sample_index(sample_index),
      .i_timebase_gen(timebase_gen),
      .i_slot_cfg    (slot_cfg),
      .o_aw_valid    (src_aw_valid[WR_SRC_CAPTURE]),
      .o_aw          (src_aw[WR_SRC_CAPTURE]),
      .i_aw_ready    (src_aw_ready[WR_SRC_CAPTURE]),
      .o_w_valid     (src_w_valid[WR_SRC_CAPTURE]),
      .o_w_data      (src_w_data[WR_SRC_CAPTURE]),
      .o_w_last      (src_w_last[WR_SRC_CAPTURE]),
      .i_w_ready     (src_w_ready[WR_SRC_CAPTURE]),
      .i_b_valid     (src_b_valid[WR_SRC_CAPTURE]),
      .i_b_resp      (src_b_resp[WR_SRC_CAPTURE]),
      .o_ar_valid    (rd_ar_valid),
      .o_ar          (rd_ar),
      .i_ar_ready    (rd_ar_ready),
      .i_r_valid     (rd_r_valid),
      .i_r_data      (rd_r_data),
      .i_r_last      (rd_r_last),
      .i_r_resp      (rd_r_resp),
      .o_r_ready     (rd_r_ready),
      .o_corr_start  (corr_start),
      .o_corr_cfg    (corr_cfg),
      .i_corr_done   (corr_done),
      .i_corr_error  (corr_error),
      .o_slot_valid  (slot_valid),
      .o_slot        (offered_slot),
      .i_slot_ready  (slot_ready),
      .i_slot_release(slot_release),
      .i_bb_req_valid(bb_req_valid),
      .i_bb_req      (bb_req),
      .o_bb_req_ready(bb_req_ready),
      .o_bb_valid    (bb_valid),
      .o_bb_sample   (bb_sample),
      .o_bb_last     (bb_last),
      .o_irq_done    (acq_irq_done),
      .o_irq_error   (acq_irq_error)
  );

  // FFT correlator
  // The busy level is for debug visibility in simulation only
  /* verilator lint_off UNUSEDSIGNAL */
  logic corr_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  jsh_fft_corr u_fft_corr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (corr_start),
      .i_cfg         (corr_cfg),
      .o_busy        (corr_busy),
      .o_done        (corr_done),
      .o_error       (corr_error),
      .i_slot_valid  (slot_valid),
      .i_slot        (offered_slot),
      .o_slot_ready  (slot_ready),
      .o_slot_release(slot_release),
      .o_bb_req_valid(bb_req_valid),
      .o_bb_req      (bb_req),
      .i_bb_req_ready(bb_req_ready),
      .i_bb_valid    (bb_valid),
      .i_bb_sample   (bb_sample),
      .i_bb_last     (bb_last),
      .o_aw_valid    (src_aw_valid[WR_SRC_RESULT]),
      .o_aw          (src_aw[WR_SRC_RESULT]),
      .i_aw_ready    (src_aw_ready[WR_SRC_RESULT]),
      .o_w_valid     (src_w_valid[WR_SRC_RESULT]),
      .o_w_data      (src_w_data[WR_SRC_RESULT]),
      .o_w_last      (src_w_last[WR_SRC_RESULT]),
      .i_w_ready     (src_w_ready[WR_SRC_RESULT]),
      .i_b_valid     (src_b_valid[WR_SRC_RESULT]),
      .i_b_resp      (src_b_resp[WR_SRC_RESULT])
  );

  // AXI4 master
  jsh_axi_master u_axi_master (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aw_valid   (src_aw_valid),
      .i_aw         (src_aw),
      .o_aw_ready   (src_aw_ready),
      .i_w_valid    (src_w_valid),
      .i_w_data     (src_w_data),
      .i_w_last     (src_w_last),
      .o_w_ready    (src_w_ready),
      .o_b_valid    (src_b_valid),
      .o_b_resp     (src_b_resp),
      .i_ar_valid   (rd_ar_valid),
      .i_ar         (rd_ar),
      .o_ar_ready   (rd_ar_ready),
      .o_r_valid    (rd_r_valid),
      .o_r_data     (rd_r_data),
      .o_r_last     (rd_r_last),
      .o_r_resp     (rd_r_resp),
      .i_r_ready    (rd_r_ready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready)
  );

endmodule
