// FFT correlator unit testbench: a front model that serves slots and blocks
// from a case file, and a memory model behind the result write port
module tb_fft_corr;
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int N = FFT_N;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Case
  int half_rows;
  int doppler_centre;
  int nc_blocks;
  int cfar_alpha;
  longint result_base;
  int num_slots;
  int slot_index[$];
  int slot_blocks[$];
  int slot_clipped[$];
  int slot_last_pos;
  bb_sample_t plain[][];
  bb_sample_t rotated[][];

  // Options
  int error_burst = -1;
  int ready_percent = 100;
  int resample_cycles = 200;
  int first_slot_cycles = 200;
  longint reset_at = 0;
  int reset_cycles = 4;
  int aw_stall = 0;
  int request_latency = 6;
  longint watchdog_cycles = 0;
  string case_file;
  string dump_file;

  // DUT
  logic start = 1'b0;
  acq_search_cfg_t cfg = '0;
  logic busy;
  logic done;
  logic error;
  logic slot_valid = 1'b0;
  acq_slot_t slot = '0;
  logic slot_ready;
  logic slot_release;
  logic bb_req_valid;
  acq_bb_req_t bb_req;
  logic bb_req_ready = 1'b0;
  logic bb_valid = 1'b0;
  bb_sample_t bb_sample = '0;
  logic bb_last = 1'b0;
  jsh_wsrc_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  jsh_fft_corr dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_cfg         (cfg),
      .o_busy        (busy),
      .o_done        (done),
      .o_error       (error),
      .i_slot_valid  (slot_valid),
      .i_slot        (slot),
      .o_slot_ready  (slot_ready),
      .o_slot_release(slot_release),
      .o_bb_req_valid(bb_req_valid),
      .o_bb_req      (bb_req),
      .i_bb_req_ready(bb_req_ready),
      .i_bb_valid    (bb_valid),
      .i_bb_sample   (bb_sample),
      .i_bb_last     (bb_last),
      .o_aw_valid    (axi.aw_valid),
      .o_aw          (axi.aw),
      .i_aw_ready    (axi.aw_ready),
      .o_w_valid     (axi.w_valid),
      .o_w_data      (axi.w_data),
      .o_w_last      (axi.w_last),
      .i_w_ready     (axi.w_ready),
      .i_b_valid     (axi.b_valid),
      .i_b_resp      (axi.b_resp)
  );

  // Case file: a cfg line, then per slot a slot line and its samples
  task automatic load_case(string path);
    int fd;
    int code;
    int slot_number;
    int blocks;
    int clipped;
    int pi, pq, ri, rq;
    string keyword;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open case file %s", path);
    code = $fscanf(fd, "%s %d %d %d %d %h %d", keyword, half_rows, doppler_centre, nc_blocks, cfar_alpha,
                   result_base, num_slots);
    if (code != 7 || keyword != "cfg") $fatal(1, "bad cfg line in %s", path);
    plain = new[num_slots];
    rotated = new[num_slots];
    for (int s = 0; s < num_slots; s++) begin
      code = $fscanf(fd, "%s %d %d %d", keyword, slot_number, blocks, clipped);
      if (code != 4 || keyword != "slot") $fatal(1, "bad slot line in %s", path);
      slot_index.push_back(slot_number);
      slot_blocks.push_back(blocks);
      slot_clipped.push_back(clipped);
      plain[s] = new[blocks * N];
      rotated[s] = new[blocks * N];
      for (int m = 0; m < blocks * N; m++) begin
        code = $fscanf(fd, "%d %d %d %d", pi, pq, ri, rq);
        if (code != 4) $fatal(1, "short sample data in %s", path);
        plain[s][m] = '{i: BB_W'(pi), q: BB_W'(pq)};
        rotated[s][m] = '{i: BB_W'(ri), q: BB_W'(rq)};
      end
    end
    $fclose(fd);
  endtask

  function automatic bit coin();
    return ($urandom_range(99) < ready_percent);
  endfunction

  // Front model: slots into alternating halves, released in the order taken
  int offered = 0;
  int taken = 0;
  int released = 0;
  int held[$];
  bit half_busy[2];
  int resample_wait;
  int errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      resample_wait = first_slot_cycles;
      half_busy[0] = 1'b0;
      half_busy[1] = 1'b0;
      held.delete();
      offered = 0;
      taken = 0;
      released = 0;
    end else begin
      if (slot_release) begin
        if (held.size() != 1) begin
          $error("release with %0d slots held", held.size());
          errors++;
        end
        if (held.size() > 0) begin
          half_busy[held[0]%2] = 1'b0;
          void'(held.pop_front());
          released++;
        end
      end
      if (slot_valid && slot_ready) begin
        held.push_back(offered);
        half_busy[offered%2] = 1'b1;
        offered++;
        taken++;
        resample_wait = resample_cycles;
      end
      if (resample_wait > 0 && busy) resample_wait--;
      if (busy && offered < num_slots && !half_busy[offered%2] && resample_wait == 0) begin
        slot_valid <= 1'b1;
        slot.slot <= slot_idx_t'(slot_index[offered]);
        slot.half <= 1'(offered % 2);
        slot.num_blocks <= ACQ_MS_W'(slot_blocks[offered]);
        slot.last <= (offered == num_slots - 1);
        slot.clipped <= CLIPPED_W'(slot_clipped[offered]);
      end else begin
        slot_valid <= 1'b0;
      end
    end
  end

  // Block reads: each request streams 1,024 samples, back to back when queued
  typedef struct {
    int position;
    int block;
    bit rotate;
    longint due;
  } block_req_t;

  block_req_t requests[$];
  longint cycle = 0;
  int stream_pos = -1;
  int stream_m;
  bit stream_rotate;
  int requests_seen = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bb_req_ready <= 1'b0;
      bb_valid <= 1'b0;
      bb_last <= 1'b0;
      stream_pos = -1;
      requests.delete();
    end else begin
      if (bb_req_valid && bb_req_ready) begin
        int position;
        position = (held.size() > 0) ? held[held.size()-1] : -1;
        if (position < 0 || bb_req.half != 1'(position % 2)) begin
          $error("block request for a half not held");
          errors++;
        end else if (int'(bb_req.block) >= slot_blocks[position]) begin
          $error("block %0d requested beyond the slot's %0d", bb_req.block, slot_blocks[position]);
          errors++;
        end else begin
          requests.push_back('{position, int'(bb_req.block), bb_req.rotate, cycle + request_latency});
        end
        requests_seen++;
      end
      bb_req_ready <= coin();

      if (stream_pos < 0 && requests.size() > 0 && requests[0].due <= cycle) begin
        stream_pos = requests[0].position;
        stream_m = requests[0].block * N;
        stream_rotate = requests[0].rotate;
        void'(requests.pop_front());
      end
      if (stream_pos >= 0) begin
        bb_valid <= 1'b1;
        bb_sample <= stream_rotate ? rotated[stream_pos][stream_m] : plain[stream_pos][stream_m];
        bb_last <= (stream_m % N == N - 1);
        if (stream_m % N == N - 1) begin
          stream_pos = -1;
        end else begin
          stream_m++;
        end
      end else begin
        bb_valid <= 1'b0;
        bb_last <= 1'b0;
      end
    end
  end

  // Memory for result writes
  jsh_wsrc_mem memory = new(axi);
  int bursts = 0;
  int stall_left = 0;
  bit stall_started = 1'b0;

  // Record bursts
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi.aw_valid && axi.aw_ready && (axi.aw.len != 8'd7 || axi.aw.addr[5:0] != '0)) begin
        $error("record burst with len %0d at %h", axi.aw.len, axi.aw.addr);
        errors++;
      end
      if (axi.w_valid && axi.w_ready && axi.w_last) bursts++;
    end
  end

  // Address stall from the first address on
  // The hold is set on the falling edge, so that the memory sees it at the rising edge that
  // samples the first address.
  always @(negedge clk) begin
    if (rst_n) begin
      if (axi.aw_valid && !stall_started) begin
        stall_started = 1'b1;
        stall_left = aw_stall;
      end
      memory.aw_hold = stall_left > 0;
      if (stall_left > 0) stall_left--;
    end
  end

  // Port rules
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.aw_valid && !axi.aw_ready |=> axi.aw_valid && $stable(axi.aw));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.w_valid && !axi.w_ready |=> axi.w_valid && $stable({axi.w_data, axi.w_last}));
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bb_req_valid && !bb_req_ready |=> bb_req_valid && $stable(bb_req));
  // Nothing is offered or taken while the reset is low
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !slot_ready && !bb_req_valid && !axi.aw_valid && !axi.w_valid);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy ##1 !done);
  a_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> busy ##1 !error);

  // Search
  longint start_cycle;
  longint end_cycle;
  bit saw_done = 1'b0;
  bit saw_error = 1'b0;
  int total_blocks;

  initial begin
    int fd;
    if (!$value$plusargs("case=%s", case_file)) $fatal(1, "no +case");
    if (!$value$plusargs("dump=%s", dump_file)) $fatal(1, "no +dump");
    void'($value$plusargs("error_burst=%d", error_burst));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("latency=%d", request_latency));
    void'($value$plusargs("first_slot=%d", first_slot_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("aw_stall=%d", aw_stall));
    load_case(case_file);

    memory.aw_ready_pct = ready_percent;
    memory.w_ready_pct = ready_percent;
    memory.b_gap = 0;
    memory.b_delay_max = 3;
    memory.error_countdown = error_burst;
    memory.run();

    total_blocks = 0;
    for (int s = 0; s < num_slots; s++) begin
      automatic int blocks = (slot_blocks[s] < nc_blocks) ? slot_blocks[s] : nc_blocks;
      total_blocks += ((blocks == 0) ? 1 : blocks) * (2 * half_rows + 1);
    end
    watchdog_cycles = longint'(total_blocks) * 1200 + 20000 + aw_stall + first_slot_cycles;

    cfg.slot_mask = '0;
    foreach (slot_index[s]) cfg.slot_mask[slot_index[s]] = 1'b1;
    cfg.doppler_centre = ROW_W'(doppler_centre);
    cfg.half_rows = ROW_W'(half_rows);
    cfg.nc_blocks = ACQ_MS_W'(nc_blocks);
    cfg.cfar_alpha = ALPHA_W'(cfar_alpha);
    cfg.result_base = AXI_ADDR_W'(result_base);

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    start <= 1'b1;
    start_cycle = cycle;
    @(posedge clk);
    start <= 1'b0;

    // Reset in mid-search, then a new search started in the first cycle after it
    if (reset_at > 0) begin
      while ((cycle - start_cycle) < reset_at) @(posedge clk);
      if (!busy) begin
        $error("search over before the reset at %0d cycles", reset_at);
        errors++;
      end
      rst_n <= 1'b0;
      repeat (reset_cycles) @(posedge clk);
      rst_n <= 1'b1;
      start <= 1'b1;
      start_cycle = cycle + 1;
      @(posedge clk);
      start <= 1'b0;
      @(posedge clk);
      if (!busy) begin
        $error("start in the first cycle after the reset not taken");
        errors++;
      end
    end

    while (!(done || error) && (cycle - start_cycle) < watchdog_cycles) @(posedge clk);
    end_cycle = cycle;
    saw_done = done;
    saw_error = error;
    repeat (20) @(posedge clk);
    if (!saw_done && !saw_error) begin
      $error("watchdog: no done or error after %0d cycles", watchdog_cycles);
      errors++;
    end
    if (busy) begin
      $error("busy after the end of the search");
      errors++;
    end
    if (released != taken) begin
      $error("%0d slots taken, %0d released", taken, released);
      errors++;
    end
    if (memory.in_flight() != 0) begin
      $error("bursts left open");
      errors++;
    end

    fd = $fopen(dump_file, "w");
    $fdisplay(fd, "end done=%0d error=%0d cycles=%0d taken=%0d released=%0d bursts=%0d requests=%0d", saw_done,
              saw_error, end_cycle - start_cycle, taken, released, bursts, requests_seen);
    foreach (memory.words[address]) begin
      $fdisplay(fd, "word %h %h", longint'(address), memory.read_word(address));
    end
    $fclose(fd);

    errors += memory.errors;
    if (errors != 0) begin
      $display("FAIL %0d testbench errors", errors);
      $fatal(1, "%0d testbench errors", errors);
    end
    $display("Search ended after %0d cycles", end_cycle - start_cycle);
    $finish;
  end

endmodule
