// jsh_fft_corr on NumPy trials through its ports: records against the model and the NumPy twin
module tb_fft_corr;
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_model_pkg::*;

  `include "acq_trials.svh"

  localparam int BLOCKS = 10;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam logic [AXI_ADDR_W-1:0] RESULT_BASE = 40'h12_3456_7840;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic i_start;
  acq_search_cfg_t i_cfg;
  logic o_busy;
  logic o_done;
  logic o_error;
  logic i_slot_valid;
  acq_slot_t i_slot;
  logic o_slot_ready;
  logic o_slot_release;
  logic o_bb_req_valid;
  acq_bb_req_t o_bb_req;
  logic i_bb_req_ready;
  logic i_bb_valid;
  bb_sample_t i_bb_sample;
  logic i_bb_last;
  logic o_aw_valid;
  axi_req_t o_aw;
  logic i_aw_ready;
  logic o_w_valid;
  logic [AXI_DATA_W-1:0] o_w_data;
  logic o_w_last;
  logic i_w_ready;
  logic i_b_valid;
  logic [1:0] i_b_resp;

  jsh_fft_corr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (i_start),
      .i_cfg         (i_cfg),
      .o_busy        (o_busy),
      .o_done        (o_done),
      .o_error       (o_error),
      .i_slot_valid  (i_slot_valid),
      .i_slot        (i_slot),
      .o_slot_ready  (o_slot_ready),
      .o_slot_release(o_slot_release),
      .o_bb_req_valid(o_bb_req_valid),
      .o_bb_req      (o_bb_req),
      .i_bb_req_ready(i_bb_req_ready),
      .i_bb_valid    (i_bb_valid),
      .i_bb_sample   (i_bb_sample),
      .i_bb_last     (i_bb_last),
      .o_aw_valid    (o_aw_valid),
      .o_aw          (o_aw),
      .i_aw_ready    (i_aw_ready),
      .o_w_valid     (o_w_valid),
      .o_w_data      (o_w_data),
      .o_w_last      (o_w_last),
      .i_w_ready     (i_w_ready),
      .i_b_valid     (i_b_valid),
      .i_b_resp      (i_b_resp)
  );

  jsh_acq_trial trials[$];
  int slots;
  longint unsigned cycle = 0;
  // Record slot whose write response is an error, or -1
  int error_slot = -1;

  // Front: slots offered in order, each held in half slot % 2 until released
  int next_offer = 0;
  int taken[$];
  int held_slot[2] = '{-1, -1};
  int last_taken = -1;
  acq_bb_req_t requests[$];
  int stream_slot = -1;
  int stream_block;
  bit stream_rotate;
  int stream_position = 0;
  int stream_start = 0;
  int releases = 0;
  int blocks_served = 0;

  // Memory side of the result writes
  bit [63:0] memory[bit [AXI_ADDR_W-4:0]];
  axi_req_t bursts[$];
  int beat = 0;
  int responses_due[$];
  bit [1:0] response_code[$];
  int records_written = 0;
  int done_pulses = 0;
  int error_pulses = 0;

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL fft_corr: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Slot offers and releases
  always @(posedge clk) begin
    if (!rst_n) begin
      i_slot_valid <= 1'b0;
    end else begin
      // A release in the cycle of a take frees the slot taken before it
      if (o_slot_release) begin
        if (last_taken < 0) jsh_check::fail("release with no slot taken");
        else held_slot[last_taken%2] = -1;
        if ($test$plusargs("TRACE")) $display("cycle %0d: slot %0d released", cycle, last_taken);
        releases++;
      end
      if (i_slot_valid && o_slot_ready) begin
        held_slot[i_slot.half] = int'(i_slot.slot);
        last_taken = int'(i_slot.slot);
        taken.push_back(int'(i_slot.slot));
        if ($test$plusargs("TRACE")) $display("cycle %0d: slot %0d taken", cycle, i_slot.slot);
        next_offer++;
      end
      if (next_offer < slots && held_slot[next_offer%2] < 0 &&
          !(i_slot_valid && o_slot_ready && next_offer == int'(i_slot.slot) + 1 &&
            (next_offer % 2) == int'(i_slot.half))) begin
        i_slot_valid <= 1'b1;
        i_slot.slot <= slot_idx_t'(next_offer);
        i_slot.half <= 1'(next_offer % 2);
        i_slot.num_blocks <= ACQ_MS_W'(BLOCKS);
        i_slot.last <= (next_offer == slots - 1);
        i_slot.clipped <= '0;
      end else begin
        i_slot_valid <= 1'b0;
      end
    end
  end

  // Block reads: two queued besides the one streaming, first sample six cycles after an idle take
  assign i_bb_req_ready = rst_n && requests.size() < 2;

  always @(posedge clk) begin
    jsh_acq_block block;
    if (!rst_n) begin
      i_bb_valid <= 1'b0;
      i_bb_last <= 1'b0;
    end else begin
      if (o_bb_req_valid && i_bb_req_ready) begin
        // A request may come in the cycle of the take itself
        if (held_slot[o_bb_req.half] < 0 &&
            !(i_slot_valid && o_slot_ready && i_slot.half == o_bb_req.half))
          jsh_check::fail($sformatf("cycle %0d: block request of half %0d, which holds no slot",
                                    cycle, o_bb_req.half));
        if (int'(o_bb_req.block) >= BLOCKS)
          jsh_check::fail($sformatf("request of block %0d", o_bb_req.block));
        requests.push_back(o_bb_req);
        if (stream_slot < 0 && requests.size() == 1) stream_start = 6;
      end
      if (stream_slot < 0 && requests.size() > 0) begin
        if (stream_start > 0) stream_start--;
        if (stream_start == 0) begin
          stream_slot = held_slot[requests[0].half];
          stream_block = int'(requests[0].block);
          stream_rotate = requests[0].rotate;
          stream_position = 0;
          void'(requests.pop_front());
        end
      end
      if (stream_slot >= 0) begin
        block = trials[stream_slot].blocks[stream_block];
        i_bb_valid <= 1'b1;
        i_bb_sample.i <= 8'(stream_rotate ? block.i_rot[stream_position] : block.i[stream_position]);
        i_bb_sample.q <= 8'(stream_rotate ? block.q_rot[stream_position] : block.q[stream_position]);
        i_bb_last <= (stream_position == 1023);
        stream_position++;
        if (stream_position == 1024) begin
          blocks_served++;
          stream_slot = -1;
          // A queued request streams from the next cycle on
          stream_start = 0;
        end
      end else begin
        i_bb_valid <= 1'b0;
        i_bb_last <= 1'b0;
      end
    end
  end

  // Result writes with random backpressure and response delay
  always @(posedge clk) begin
    if (!rst_n) begin
      i_aw_ready <= 1'b0;
      i_w_ready <= 1'b0;
      i_b_valid <= 1'b0;
    end else begin
      if (o_aw_valid && i_aw_ready) begin
        if (o_aw.len != 8'd7) jsh_check::fail($sformatf("record burst of %0d beats", o_aw.len + 1));
        bursts.push_back(o_aw);
      end
      if (o_w_valid && i_w_ready) begin
        if (bursts.size() == 0) begin
          jsh_check::fail("write data before its address");
        end else begin
          memory[(bursts[0].addr+8*beat)>>3] = o_w_data;
          beat++;
          if (o_w_last != (beat == 8)) jsh_check::fail($sformatf("o_w_last on beat %0d", beat));
          if (beat == 8) begin
            beat = 0;
            records_written++;
            responses_due.push_back($urandom_range(1, 40));
            response_code.push_back(
                (int'((bursts[0].addr - RESULT_BASE) / 64) == error_slot) ? 2'b10 : 2'b00);
            void'(bursts.pop_front());
          end
        end
      end
      i_aw_ready <= chance(70);
      i_w_ready <= chance(80);
      if (i_b_valid) begin
        i_b_valid <= 1'b0;
      end else if (responses_due.size() > 0) begin
        if (responses_due[0] > 0) responses_due[0]--;
        else begin
          i_b_valid <= 1'b1;
          i_b_resp <= response_code.pop_front();
          void'(responses_due.pop_front());
        end
      end
      if (o_done) done_pulses++;
      if (o_error) error_pulses++;
    end
  end

  initial begin
    string folder;
    int count;
    jsh_acq_corr corr;
    jsh_acq_entry list[$];
    bit [63:0] words[8];
    bit [63:0] numpy_words[8];
    longint unsigned started;
    jsh_acq_trial trial;
    int first;
    int alpha;

    if (!$value$plusargs("TRIALS_DIR=%s", folder)) folder = "build/unit/fft_detect/trials";
    if (!$value$plusargs("TRIALS=%d", count)) count = 4;
    void'($value$plusargs("ERROR_SLOT=%d", error_slot));
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("ALPHA=%d", alpha)) alpha = 966;
    slots = count;
    for (int t = 0; t < count; t++) begin
      trial = new();
      trials.push_back(trial);
      if (!trials[t].load(folder, first + t, BLOCKS)) jsh_check::fatal("trial files missing");
    end

    i_start = 1'b0;
    i_cfg = '0;
    i_cfg.slot_mask = NUM_SLOTS'((1 << count) - 1);
    i_cfg.doppler_centre = 0;
    i_cfg.half_rows = 10;
    i_cfg.nc_blocks = BLOCKS;
    i_cfg.cfar_alpha = ALPHA_W'(alpha);
    i_cfg.result_base = RESULT_BASE;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    i_start <= 1'b1;
    @(posedge clk);
    i_start <= 1'b0;
    started = cycle;
    @(posedge clk);
    if (!o_busy) jsh_check::fail("o_busy low after the start");

    while (!(o_done || o_error)) @(posedge clk);
    @(posedge clk);
    $display("trials %0d to %0d: search of %0d slots ended after %0d cycles: %0d records, %0d blocks, %0d releases",
             first, first + count - 1, count, cycle - started, records_written, blocks_served, releases);
    if (o_busy) jsh_check::fail("o_busy still high after the end");
    repeat (200) @(posedge clk);
    if (done_pulses + error_pulses != 1)
      jsh_check::fail($sformatf("%0d done and %0d error pulses", done_pulses, error_pulses));

    corr = new();
    corr.nc_blocks = BLOCKS;
    corr.alpha = alpha;
    for (int t = 0; t < count; t++) begin
      corr.search(trials[t].blocks, BLOCKS, list);
      jsh_acq_corr::record(list, 0, numpy_words);
      for (int w = 0; w < 8; w++)
        jsh_check::expect_equal(numpy_words[w], trials[t].expected[w],
                                $sformatf("model against NumPy, trial %0d word %0d", t, w));
      jsh_acq_corr::record(list, t, words);
      if (error_slot >= 0 && t > error_slot) begin
        for (int w = 0; w < 8; w++)
          if (memory.exists((RESULT_BASE + 64 * t + 8 * w) >> 3))
            jsh_check::fail($sformatf("record of slot %0d written after the error", t));
        continue;
      end
      for (int w = 0; w < 8; w++)
        jsh_check::expect_equal(memory.exists((RESULT_BASE + 64 * t + 8 * w) >> 3) ?
                                memory[(RESULT_BASE+64*t+8*w)>>3] : 64'hDEAD_0000_0000_DEAD,
                                words[w], $sformatf("design against model, slot %0d word %0d", t, w));
      $display("slot %0d: %0d entries bit-exact", t, list.size());
    end
    if (error_slot < 0 && done_pulses != 1) jsh_check::fail("no o_done");
    if (error_slot >= 0 && error_pulses != 1) jsh_check::fail("no o_error after the error response");
    if (releases != taken.size())
      jsh_check::fail($sformatf("%0d slots taken, %0d released", taken.size(), releases));
    if (jsh_check::errors == 0) $display("PASS fft_corr %0d trials", count);
    else $display("FAIL fft_corr: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
