// jsh_fft unit testbench
//
// Drives the frames of WORK/stim.txt (written by fft_tb.py gen, with their gaps
// and resets) into a forward and an inverse build, and with ROUND_TRIP into an
// inverse build fed by the forward output. Each output frame is checked
// bit-exactly against WORK/exp_*.txt (the model of fft_model.py), with its
// order (o_index), o_last, contiguity and the fixed latency, and written to
// WORK/out_*.txt for the float check against NumPy (fft_tb.py check).
`ifndef FWD_SCALE
`define FWD_SCALE 10'h3FF
`endif
`ifndef INV_SCALE
`define INV_SCALE 10'h3FF
`endif
`ifndef RT_SCALE
`define RT_SCALE 10'h000
`endif
`ifndef DATA_W
`define DATA_W 16
`endif

module tb_fft;

  localparam int N = 1024;
  localparam int DATA_W = `DATA_W;
  localparam int LATENCY = 1050;
  localparam int MAX_FRAMES = 64;
  localparam int NUM_DUTS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic in_valid = 1'b0;
  logic signed [DATA_W-1:0] in_re = '0;
  logic signed [DATA_W-1:0] in_im = '0;

  int num_frames;
  int stim_re[MAX_FRAMES][N];
  int stim_im[MAX_FRAMES][N];
  int gap[MAX_FRAMES];
  int rst_len[MAX_FRAMES];
  int cut[MAX_FRAMES];
  int exp_re[NUM_DUTS][MAX_FRAMES][N];
  int exp_im[NUM_DUTS][MAX_FRAMES][N];
  longint start_cycle[MAX_FRAMES];
  longint reset_cycle[$];
  string work;
  int errors = 0;

  // DUTs: 0 forward, 1 inverse, 2 inverse of the forward output
  logic dut_valid[NUM_DUTS];
  logic signed [DATA_W-1:0] dut_re[NUM_DUTS];
  logic signed [DATA_W-1:0] dut_im[NUM_DUTS];
  logic [9:0] dut_index[NUM_DUTS];
  logic dut_last[NUM_DUTS];

  jsh_fft #(
      .INVERSE(1'b0),
      .DATA_W (DATA_W),
      .SCALE  (`FWD_SCALE)
  ) u_fwd (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_re   (in_re),
      .i_im   (in_im),
      .o_valid(dut_valid[0]),
      .o_re   (dut_re[0]),
      .o_im   (dut_im[0]),
      .o_index(dut_index[0]),
      .o_last (dut_last[0])
  );

  jsh_fft #(
      .INVERSE(1'b1),
      .DATA_W (DATA_W),
      .SCALE  (`INV_SCALE)
  ) u_inv (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_re   (in_re),
      .i_im   (in_im),
      .o_valid(dut_valid[1]),
      .o_re   (dut_re[1]),
      .o_im   (dut_im[1]),
      .o_index(dut_index[1]),
      .o_last (dut_last[1])
  );

`ifdef ROUND_TRIP
  localparam bit ROUND_TRIP = 1'b1;

  jsh_fft #(
      .INVERSE(1'b1),
      .DATA_W (DATA_W),
      .SCALE  (`RT_SCALE)
  ) u_rt (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(dut_valid[0]),
      .i_re   (dut_re[0]),
      .i_im   (dut_im[0]),
      .o_valid(dut_valid[2]),
      .o_re   (dut_re[2]),
      .o_im   (dut_im[2]),
      .o_index(dut_index[2]),
      .o_last (dut_last[2])
  );
`else
  localparam bit ROUND_TRIP = 1'b0;
  assign dut_valid[2] = 1'b0;
  assign dut_re[2] = '0;
  assign dut_im[2] = '0;
  assign dut_index[2] = '0;
  assign dut_last[2] = 1'b0;
`endif

  // The DUT's latency from the stimulus and its output order
  function automatic int dut_latency(int d);
    return (d == 2) ? 2 * LATENCY : LATENCY;
  endfunction

  function automatic int expected_index(int d, int pos);
    int r = 0;
    if (d != 0) begin
      return pos;
    end
    for (int b = 0; b < 10; b++) begin
      r = (r << 1) | ((pos >> b) & 1);
    end
    return r;
  endfunction

  // A frame is lost when a reset falls between its first input and its last output
  function automatic bit frame_lost(int d, int f);
    foreach (reset_cycle[k]) begin
      if ((reset_cycle[k] >= start_cycle[f]) &&
          (reset_cycle[k] < start_cycle[f] + dut_latency(d) + N)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string dut_name(int d);
    return (d == 0) ? "fwd" : ((d == 1) ? "inv" : "rt");
  endfunction

  // Files
  task automatic read_files();
    int fd;
    int code;
    string kind;
    fd = $fopen({work, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.txt", work);
    code = $fscanf(fd, "%d\n", num_frames);
    if ((num_frames < 1) || (num_frames > MAX_FRAMES)) $fatal(1, "bad frame count %0d", num_frames);
    for (int f = 0; f < num_frames; f++) begin
      code = $fscanf(fd, "%d %d %d %s\n", gap[f], rst_len[f], cut[f], kind);
      for (int p = 0; p < N; p++) begin
        code = $fscanf(fd, "%d %d\n", stim_re[f][p], stim_im[f][p]);
      end
    end
    $fclose(fd);
    for (int d = 0; d < NUM_DUTS; d++) begin
      fd = $fopen({work, "/exp_", dut_name(d), ".txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open the expected outputs of %s", dut_name(d));
      for (int f = 0; f < num_frames; f++) begin
        for (int p = 0; p < N; p++) begin
          code = $fscanf(fd, "%d %d\n", exp_re[d][f][p], exp_im[d][f][p]);
        end
      end
      $fclose(fd);
    end
  endtask

  // Driver: each frame waits its gap (then an optional reset), then runs
  // 1,024 valid cycles in a row
  bit driver_done = 1'b0;

  initial begin
    if (!$value$plusargs("work=%s", work)) $fatal(1, "+work=DIR missing");
    read_files();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int f = 0; f < num_frames; f++) begin
      for (int k = 0; k < gap[f]; k++) begin
        @(posedge clk);
        in_valid <= 1'b0;
        in_re <= 'x;
        in_im <= 'x;
      end
      if (rst_len[f] > 0) begin
        @(posedge clk);
        in_valid <= 1'b0;
        rst_n <= 1'b0;
        for (int k = 0; k < rst_len[f]; k++) begin
          @(posedge clk);
          reset_cycle.push_back(cycle);
        end
        rst_n <= 1'b1;
      end
      // A cut frame is reset after its first cut samples and sent again whole
      if (cut[f] > 0) begin
        for (int p = 0; p < cut[f]; p++) begin
          @(posedge clk);
          in_valid <= 1'b1;
          in_re <= DATA_W'(stim_re[f][p]);
          in_im <= DATA_W'(stim_im[f][p]);
        end
        @(posedge clk);
        in_valid <= 1'b0;
        rst_n <= 1'b0;
        @(posedge clk);
        reset_cycle.push_back(cycle);
        rst_n <= 1'b1;
      end
      for (int p = 0; p < N; p++) begin
        @(posedge clk);
        // the DUT takes the sample at the next edge
        if (p == 0) start_cycle[f] = cycle + 1;
        in_valid <= 1'b1;
        in_re <= DATA_W'(stim_re[f][p]);
        in_im <= DATA_W'(stim_im[f][p]);
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
    driver_done = 1'b1;
  end

  // Monitors
  int pos[NUM_DUTS];
  int cur[NUM_DUTS];
  bit seen[NUM_DUTS][MAX_FRAMES];
  int out_fd[NUM_DUTS];

  initial begin
    for (int d = 0; d < NUM_DUTS; d++) begin
      pos[d] = 0;
      cur[d] = -1;
    end
  end

  task automatic error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    for (int d = 0; d < NUM_DUTS; d++) begin
      if (!rst_n) begin
        pos[d] = 0;
        cur[d] = -1;
      end else if (dut_valid[d]) begin
        if (pos[d] == 0) begin
          cur[d] = -1;
          for (int f = 0; f < num_frames; f++) begin
            if (start_cycle[f] + dut_latency(d) == cycle) cur[d] = f;
          end
          if (cur[d] < 0) begin
            error($sformatf("%s: output frame at no expected cycle", dut_name(d)));
          end else begin
            $fdisplay(out_fd[d], "frame %0d", cur[d]);
          end
        end
        if (cur[d] >= 0) begin
          if (int'(dut_index[d]) != expected_index(d, pos[d])) begin
            error($sformatf("%s frame %0d position %0d: o_index %0d", dut_name(d), cur[d],
                            pos[d], dut_index[d]));
          end
          if (dut_last[d] != (pos[d] == N - 1)) begin
            error($sformatf("%s frame %0d position %0d: o_last %0b", dut_name(d), cur[d], pos[d],
                            dut_last[d]));
          end
          if ((int'(dut_re[d]) != exp_re[d][cur[d]][pos[d]]) ||
              (int'(dut_im[d]) != exp_im[d][cur[d]][pos[d]])) begin
            error($sformatf("%s frame %0d position %0d: (%0d, %0d), model (%0d, %0d)", dut_name(d),
                            cur[d], pos[d], dut_re[d], dut_im[d], exp_re[d][cur[d]][pos[d]],
                            exp_im[d][cur[d]][pos[d]]));
          end
          $fdisplay(out_fd[d], "%0d %0d %0d %0d", pos[d], dut_index[d], dut_re[d], dut_im[d]);
        end
        pos[d]++;
        if (pos[d] == N) begin
          if (cur[d] >= 0) seen[d][cur[d]] = 1'b1;
          pos[d] = 0;
        end
      end else if (pos[d] != 0) begin
        error($sformatf("%s: output frame broken at position %0d", dut_name(d), pos[d]));
        pos[d] = 0;
      end else if (dut_last[d]) begin
        error($sformatf("%s: o_last without o_valid", dut_name(d)));
      end
    end
  end

  initial begin
    static int checked = 0;
    if (!$value$plusargs("work=%s", work)) $fatal(1, "+work=DIR missing");
    for (int d = 0; d < NUM_DUTS; d++) begin
      out_fd[d] = $fopen({work, "/out_", dut_name(d), ".txt"}, "w");
    end
    wait (driver_done);
    repeat (2 * LATENCY + N + 10) @(posedge clk);
    for (int d = 0; d < NUM_DUTS; d++) begin
      if ((d == 2) && !ROUND_TRIP) continue;
      for (int f = 0; f < num_frames; f++) begin
        if (frame_lost(d, f)) begin
          if (seen[d][f]) error($sformatf("%s frame %0d survived a reset", dut_name(d), f));
        end else if (!seen[d][f]) begin
          error($sformatf("%s frame %0d never came out whole", dut_name(d), f));
        end else begin
          checked++;
        end
      end
      $fclose(out_fd[d]);
    end
    if (errors == 0) begin
      $display("PASS: %0d output frames bit-exact, in order and at latency %0d", checked, LATENCY);
    end else begin
      $display("FAIL: %0d errors", errors);
      $error("tb_fft failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(3.0 * 400000);
    $display("FAIL: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
