// jsh_fft against the reference model frame by frame, and against an exact DFT within the error bound
`ifndef FFT_INVERSE
`define FFT_INVERSE 0
`endif
`ifndef FFT_SCALE
`define FFT_SCALE 10'h3FF
`endif
`ifndef FFT_AMPLITUDE
`define FFT_AMPLITUDE 32750
`endif

module tb_fft;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  // Modulus bound of the input samples, inside the overflow contract
  parameter bit INVERSE = `FFT_INVERSE;
  parameter logic [9:0] SCALE = `FFT_SCALE;
  parameter int DATA_W = 16;
  parameter int AMPLITUDE = `FFT_AMPLITUDE;
  parameter int FRAMES = 8;

  localparam int N = 1024;
  localparam int LATENCY = 1050;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic i_valid;
  logic signed [DATA_W-1:0] i_re;
  logic signed [DATA_W-1:0] i_im;
  logic o_valid;
  logic signed [DATA_W-1:0] o_re;
  logic signed [DATA_W-1:0] o_im;
  logic [9:0] o_index;
  logic o_last;

  jsh_fft #(
      .INVERSE(INVERSE),
      .DATA_W (DATA_W),
      .SCALE  (SCALE)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .i_re   (i_re),
      .i_im   (i_im),
      .o_valid(o_valid),
      .o_re   (o_re),
      .o_im   (o_im),
      .o_index(o_index),
      .o_last (o_last)
  );

  // Expected frames in order, and the input valid history for the latency check
  longint expect_re[$][N];
  longint expect_im[$][N];
  real exact_re[$][N];
  real exact_im[$][N];
  bit valid_history[$];
  longint unsigned cycle = 0;
  int out_position = 0;
  int frames_out = 0;
  int samples_checked = 0;
  real worst_error = 0.0;
  real bound;
  bit checking = 0;

  static real cos_table[N];
  static real sin_table[N];

  function automatic real error_bound();
    real e = 0.0;
    real entering;
    int clear_after;
    int clear_before;
    for (int s = 0; s < 10; s++) begin
      clear_after = 0;
      for (int t = s + 1; t < 10; t++) clear_after += !SCALE[t];
      if (SCALE[s]) e += 0.7072 * (2.0 ** clear_after);
    end
    // Twiddle passes follow stages 1, 3, 5 and 7 in both builds
    for (int t = 1; t < 9; t += 2) begin
      clear_after = 0;
      clear_before = 0;
      for (int s = t + 1; s < 10; s++) clear_after += !SCALE[s];
      for (int s = 0; s <= t; s++) clear_before += !SCALE[s];
      entering = (AMPLITUDE + 10.0) * (2.0 ** clear_before) * 1.0002;
      e += (0.7072 + 4.26e-5 * entering) * (2.0 ** clear_after);
    end
    return 1.0002 * e;
  endfunction

  // Exact transform of the integer frame, divided by 2 per set SCALE bit, in output order
  function automatic void exact(const ref longint re[N], const ref longint im[N],
                                output real out_re[N], output real out_im[N]);
    real divide;
    real sr;
    real si;
    int k;
    int e;
    divide = 2.0 ** $countones(SCALE);
    for (int j = 0; j < N; j++) begin
      sr = 0.0;
      si = 0.0;
      if (!INVERSE) begin
        k = jsh_acq_fft::bitrev(j);
        for (int t = 0; t < N; t++) begin
          e = (k * t) % N;
          sr += re[t] * cos_table[e] + im[t] * sin_table[e];
          si += im[t] * cos_table[e] - re[t] * sin_table[e];
        end
      end else begin
        for (int i = 0; i < N; i++) begin
          k = jsh_acq_fft::bitrev(i);
          e = (k * j) % N;
          sr += re[i] * cos_table[e] - im[i] * sin_table[e];
          si += im[i] * cos_table[e] + re[i] * sin_table[e];
        end
      end
      out_re[j] = sr / divide;
      out_im[j] = si / divide;
    end
  endfunction

  // Input frame of one of several kinds, modulus at most AMPLITUDE
  function automatic void make_frame(int kind, output longint re[N], output longint im[N]);
    int limit;
    real angle;
    limit = int'($floor(AMPLITUDE / 1.4143));
    for (int n = 0; n < N; n++) begin
      case (kind)
        0: begin
          re[n] = $signed($urandom_range(0, 2 * limit)) - limit;
          im[n] = $signed($urandom_range(0, 2 * limit)) - limit;
        end
        1: begin
          re[n] = (n == 37) ? AMPLITUDE : 0;
          im[n] = 0;
        end
        2: begin
          re[n] = limit;
          im[n] = -limit;
        end
        3: begin
          angle = 2.0 * 3.14159265358979323846 * 117.25 * n / N;
          re[n] = longint'($floor(AMPLITUDE * 0.999 * $cos(angle)));
          im[n] = longint'($floor(AMPLITUDE * 0.999 * $sin(angle)));
        end
        default: begin
          re[n] = (($urandom() & 1) ? limit : -limit);
          im[n] = (($urandom() & 1) ? limit : -limit);
        end
      endcase
    end
  endfunction

  task automatic send_frame(int kind, int gap);
    longint re[N];
    longint im[N];
    real xr[N];
    real xi[N];
    jsh_acq_fft model;
    make_frame(kind, re, im);
    model = new(INVERSE, SCALE, DATA_W);
    model.re = re;
    model.im = im;
    model.run();
    if (model.wraps != 0) jsh_check::fail("model wrapped inside the overflow contract");
    expect_re.push_back(model.re);
    expect_im.push_back(model.im);
    exact(re, im, xr, xi);
    exact_re.push_back(xr);
    exact_im.push_back(xi);
    for (int n = 0; n < N; n++) begin
      i_valid <= 1'b1;
      i_re <= DATA_W'(re[n]);
      i_im <= DATA_W'(im[n]);
      @(posedge clk);
    end
    i_valid <= 1'b0;
    i_re <= 'x;
    i_im <= 'x;
    repeat (gap) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      jsh_check::fail("watchdog");
      $display("FAIL fft: watchdog");
      $finish;
    end
    if (checking) begin
      valid_history.push_back(i_valid === 1'b1 && rst_n === 1'b1);
      if (valid_history.size() > LATENCY) begin
        if (o_valid !== valid_history[0])
          jsh_check::fail($sformatf("cycle %0d: o_valid %b, input valid %0d cycles before was %b",
                                    cycle, o_valid, LATENCY, valid_history[0]));
        void'(valid_history.pop_front());
      end
      if (o_valid === 1'b1) check_output();
    end
  end

  function automatic void check_output();
    int want_index;
    real error;
    if (expect_re.size() == 0) begin
      jsh_check::fail($sformatf("cycle %0d: output with no frame sent", cycle));
      return;
    end
    want_index = INVERSE ? out_position : jsh_acq_fft::bitrev(out_position);
    jsh_check::expect_equal(o_index, want_index, $sformatf("o_index at position %0d", out_position));
    jsh_check::expect_equal(o_last, out_position == N - 1,
                            $sformatf("o_last at position %0d", out_position));
    jsh_check::expect_equal(longint'(o_re), expect_re[0][out_position],
                            $sformatf("frame %0d position %0d re", frames_out, out_position));
    jsh_check::expect_equal(longint'(o_im), expect_im[0][out_position],
                            $sformatf("frame %0d position %0d im", frames_out, out_position));
    error = $sqrt((real'(o_re) - exact_re[0][out_position]) ** 2 +
                  (real'(o_im) - exact_im[0][out_position]) ** 2);
    if (error > worst_error) worst_error = error;
    if (error > bound)
      jsh_check::fail($sformatf("frame %0d position %0d off the exact transform by %.2f, bound %.2f",
                                frames_out, out_position, error, bound));
    samples_checked++;
    out_position++;
    if (out_position == N) begin
      out_position = 0;
      frames_out++;
      void'(expect_re.pop_front());
      void'(expect_im.pop_front());
      void'(exact_re.pop_front());
      void'(exact_im.pop_front());
    end
  endfunction

  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    // Frames in flight are dropped, and no output may follow from them
    expect_re.delete();
    expect_im.delete();
    exact_re.delete();
    exact_im.delete();
    out_position = 0;
    foreach (valid_history[k]) valid_history[k] = 0;
  endtask

  initial begin
    int frames_sent;
    for (int e = 0; e < N; e++) begin
      cos_table[e] = $cos(2.0 * 3.14159265358979323846 * e / N);
      sin_table[e] = $sin(2.0 * 3.14159265358979323846 * e / N);
    end
    bound = error_bound();
    $display("jsh_fft INVERSE %0d SCALE %03h DATA_W %0d, inputs of modulus up to %0d, error bound %.2f",
             INVERSE, SCALE, DATA_W, AMPLITUDE, bound);
    i_valid = 1'b0;
    i_re = '0;
    i_im = '0;
    repeat (5) @(posedge clk);
    checking = 1;
    rst_n <= 1'b1;
    @(posedge clk);

    // Back-to-back frames of every kind, then frames with gaps
    frames_sent = 0;
    for (int f = 0; f < FRAMES; f++) begin
      send_frame(f % 5, (f < FRAMES / 2) ? 0 : $urandom_range(1, 700));
      frames_sent++;
    end

    // Reset in the middle of a frame while earlier frames are still in the pipeline
    fork
      send_frame(0, 0);
      begin
        repeat (600) @(posedge clk);
        reset_pulse(3);
      end
    join_any
    disable fork;
    i_valid <= 1'b0;
    // A frame in the first cycle after the reset
    send_frame(0, 0);
    send_frame(3, 0);
    frames_sent += 2;
    repeat (LATENCY + 50) @(posedge clk);

    if (expect_re.size() != 0)
      jsh_check::fail($sformatf("%0d frames never came out", expect_re.size()));
    $display("%0d frames and %0d samples checked, worst error %.3f against bound %.2f",
             frames_out, samples_checked, worst_error, bound);
    if (frames_out != FRAMES + 2)
      jsh_check::fail($sformatf("%0d frames out, %0d expected", frames_out, FRAMES + 2));
    if (jsh_check::errors == 0) $display("PASS fft");
    else $display("FAIL fft: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
