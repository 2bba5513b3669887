// Scheduler with a writer model and free lanes, for the block order proof
module sched_ring_fv
  import jsh_pkg::*;
(
    input logic clk,

    // Free choices of the environment
    input logic                        go,
    input logic                        go_write,
    input logic       [           2:0] addr_select,
    input logic       [REG_DATA_W-1:0] wdata,
    input logic                        writer_step,
    input logic       [           1:0] lane_ready,
    input logic       [           1:0] lane_done,
    input logic       [           1:0] lane_abandon,
    input logic                        ev_ready,
    input logic                        wreq_ready,
    input nco_words_t                  words,
    input logic                        loop_inject,
    input ch_t                         loop_ch,
    input gen_t                        loop_gen,
    input block_t                      loop_apply,
    input logic                        loop_stop,
    input logic                        input_lost,
    input logic                        release_go,
    input logic                        release_pick
);

  localparam int NUM_CH = 2;
  localparam int NUM_LN = 2;
  localparam int NUM_BD = 1;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  block_t writer_block[NUM_BD];
  logic input_lost_band[NUM_BD];
  logic disp_valid[NUM_LN];
  dispatch_t disp[NUM_LN];
  logic disp_ready[NUM_LN];
  logic wb_valid[NUM_LN];
  writeback_t wb[NUM_LN];
  logic wb_ready[NUM_LN];
  logic ev_valid;
  event_t ev;
  logic wreq_valid;
  word_req_t wreq;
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

  jsh_lane_sched #(
      .NUM_CH(NUM_CH),
      .NUM_LN(NUM_LN),
      .NUM_BD(NUM_BD)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_reg_req        (reg_req),
      .o_reg_rsp        (reg_rsp),
      .i_writer_block   (writer_block),
      .i_input_lost     (input_lost_band),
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

  // Register requests, held until their response
  logic [REG_ADDR_W-1:0] address;
  always_comb begin
    case (addr_select)
      3'd0: address = WIN_SCHED + REG_CMD;
      3'd1: address = WIN_SCHED + REG_CMD_CFG;
      3'd2: address = WIN_SCHED + REG_CMD_BLOCK_LO;
      3'd3: address = WIN_SCHED + REG_CMD_RESULT;
      3'd4: address = WIN_SCHED + REG_CORE_KHZ;
      3'd5: address = WIN_CHAN + REG_CH_STATE;
      default: address = WIN_SCHED + REG_CMD;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_req <= '0;
    end else if (reg_req.valid) begin
      if (reg_rsp.valid) reg_req.valid <= 1'b0;
    end else if (go) begin
      reg_req.valid <= 1'b1;
      reg_req.write <= go_write;
      reg_req.addr  <= address;
      reg_req.wdata <= wdata;
    end
  end

  // Writer model
  always_ff @(posedge clk) begin
    if (!rst_n) writer_block[0] <= '0;
    else if (writer_step) writer_block[0] <= writer_block[0] + 1'b1;
  end
  assign input_lost_band[0] = input_lost && rst_n;

  // Lanes: one block each, finished at a free time
  logic job_valid[NUM_LN];
  dispatch_t job[NUM_LN];
  for (genvar lane = 0; lane < NUM_LN; lane++) begin : g_lane
    assign disp_ready[lane] = lane_ready[lane] && !job_valid[lane];
    assign wb_valid[lane]   = job_valid[lane] && lane_done[lane];
    always_comb begin
      wb[lane] = '0;
      wb[lane].ch = job[lane].ch;
      wb[lane].block = job[lane].block;
      wb[lane].ctx = job[lane].ctx;
      wb[lane].abandoned = lane_abandon[lane];
    end
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_valid[lane] <= 1'b0;
        job[lane] <= '0;
      end else begin
        if (wb_valid[lane] && wb_ready[lane]) job_valid[lane] <= 1'b0;
        if (disp_valid[lane] && disp_ready[lane]) begin
          job_valid[lane] <= 1'b1;
          job[lane] <= disp[lane];
        end
      end
    end
  end

  // NCO bank: answers a request in the next cycle, or sends a loop update
  logic wreq_taken_r;
  word_req_t wreq_r;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wreq_taken_r <= 1'b0;
      wreq_r <= '0;
    end else begin
      wreq_taken_r <= wreq_valid && wreq_ready;
      wreq_r <= wreq;
    end
  end
  always_comb begin
    wrsp = '0;
    wrsp_valid = 1'b0;
    if (wreq_taken_r) begin
      wrsp_valid = 1'b1;
      wrsp.src = wreq_r.src;
      wrsp.ch = wreq_r.upd.ch;
      wrsp.gen = wreq_r.upd.gen;
      wrsp.words = words;
      wrsp.apply_block = wreq_r.upd.apply_block;
    end else if (loop_inject && rst_n) begin
      wrsp_valid = 1'b1;
      wrsp.src = WSRC_LOOP;
      wrsp.ch = loop_ch;
      wrsp.gen = loop_gen;
      wrsp.words = words;
      wrsp.apply_block = loop_apply;
      wrsp.stop = loop_stop;
    end
  end

  // Chain: a stop event is released at a free time after it is taken
  logic [NUM_CH-1:0] draining;
  logic [NUM_CH-1:0] running;
  logic [NUM_CH-1:0] outstanding;
  block_t [NUM_CH-1:0] expected;
  logic ev_taken;
  assign ev_taken = ev_valid && ev_ready;
  assign released_ch = ch_t'(release_pick);
  assign released_valid = rst_n && release_go && draining[release_pick];

  // Reference: every block of a run is dispatched once, in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= '0;
      running <= '0;
      outstanding <= '0;
      expected[0] <= '0;
      expected[1] <= '0;
    end else begin
      if (released_valid) draining[release_pick] <= 1'b0;
      for (int lane = 0; lane < NUM_LN; lane++) begin
        if (wb_valid[lane] && wb_ready[lane]) begin
          outstanding[wb[lane].ch[0]] <= 1'b0;
          if (!wb[lane].abandoned) expected[wb[lane].ch[0]] <= wb[lane].block + 1'b1;
        end
        if (disp_valid[lane] && disp_ready[lane]) outstanding[disp[lane].ch[0]] <= 1'b1;
      end
      if (ev_taken && ev.kind == EV_START) begin
        running[ev.ch[0]]  <= 1'b1;
        expected[ev.ch[0]] <= block_of(ev.sample);
      end
      if (ev_taken && ev.kind == EV_STOP) begin
        running[ev.ch[0]]  <= 1'b0;
        draining[ev.ch[0]] <= 1'b1;
      end
    end
  end

  logic [NUM_LN-1:0] taken;
  for (genvar lane = 0; lane < NUM_LN; lane++) begin : g_taken
    assign taken[lane] = disp_valid[lane] && disp_ready[lane];
  end

  // Dispatched blocks: in order, one lane at a time, complete in the ring
  for (genvar lane = 0; lane < NUM_LN; lane++) begin : g_order
    a_dispatch_in_order :
    assert property (@(posedge clk) !rst_n || !taken[lane] ||
                     (running[disp[lane].ch[0]] && !outstanding[disp[lane].ch[0]] &&
                      disp[lane].block == expected[disp[lane].ch[0]] &&
                      disp[lane].block < writer_block[0]));
  end

  a_one_lane_per_channel :
  assert property (@(posedge clk) !rst_n || !(taken[0] && taken[1] && disp[0].ch == disp[1].ch));

  // A stop carries the first block not run, and no block of the run is on a lane
  a_stop_in_order :
  assert property (@(posedge clk) !rst_n || !(ev_taken && ev.kind == EV_STOP) ||
                   (running[ev.ch[0]] && !outstanding[ev.ch[0]] &&
                    ev.sample == {expected[ev.ch[0]], 8'h00}));

  // Nothing runs outside a started run
  a_start_when_idle :
  assert property (@(posedge clk) !rst_n || !(ev_taken && ev.kind == EV_START) ||
                   (!running[ev.ch[0]] && !draining[ev.ch[0]]));

  // Reachability: a second block of one run, and a stop after blocks ran
  logic [NUM_CH-1:0] ran_block;
  always_ff @(posedge clk) begin
    if (!rst_n) ran_block <= '0;
    else if (taken[0]) ran_block[disp[0].ch[0]] <= 1'b1;
  end

  c_second_block :
  cover property (@(posedge clk) rst_n && taken[1] && ran_block[disp[1].ch[0]]);
  c_stop_after_blocks :
  cover property (@(posedge clk) rst_n && ev_taken && ev.kind == EV_STOP && ran_block[ev.ch[0]]);

  // Channel numbers stay inside the build
  a_channel_range :
  assert property (@(posedge clk) !rst_n || !ev_taken || int'(ev.ch) < NUM_CH);

endmodule
