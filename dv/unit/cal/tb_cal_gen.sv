// Calibration generator testbench: random runs, stops and ADC resets, with every
// DAC sample written to a log that gen_check.py compares with its own model
`timescale 1ns / 1ps
module tb_cal_gen;
  import jsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;

  logic adc_clk = 1'b0;
  logic adc_rst_n = 1'b0;
  logic adc_valid = 1'b0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic [NUM_SLOTS-1:0][FREQ_W-1:0] words;
  logic [FREQ_W-1:0] chip_rate;
  logic [NUM_SLOTS-1:0][3:0] batch;
  logic [7:0] window;
  logic [3:0] batches;
  logic signed [DAC_W-1:0] dac_i;
  logic signed [DAC_W-1:0] dac_q;
  logic marker;
  logic running;

  always #12.5 adc_clk = !adc_clk;
  always #1.5 clk = !clk;

  jsh_cal_gen dut (
      .i_adc_clk   (adc_clk),
      .i_adc_rst_n (adc_rst_n),
      .i_adc_valid (adc_valid),
      .o_dac_i     (dac_i),
      .o_dac_q     (dac_q),
      .o_marker    (marker),
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_carr_words(words),
      .i_chip_rate (chip_rate),
      .i_batch     (batch),
      .i_window    (window),
      .i_batches   (batches),
      .o_running   (running)
  );

  int log_file;
  int errors = 0;
  int adc_cycles = 0;
  int valid_percent = 100;
  string log_path;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL: %s", text);
  endfunction

  // Every valid edge, the DAC sample that the ADC takes with it
  always @(posedge adc_clk) begin
    adc_cycles++;
    if (adc_rst_n && adc_valid) begin
      $fdisplay(log_file, "S %0d %0d %0d", dac_i, dac_q, marker);
    end
    if (adc_cycles > WATCHDOG_CYCLES) begin
      fail("cycle watchdog");
      $finish;
    end
  end

  always @(negedge adc_clk) begin
    adc_valid <= ($urandom_range(99) < valid_percent);
  end

  task automatic adc_wait(input int cycles);
    repeat (cycles) @(posedge adc_clk);
  endtask

  // Random words (the offsets are the sequencer's), batches of count slots
  task automatic configure(input logic [FREQ_W-1:0] rate, input int count, input int epochs);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      words[slot] = $urandom;
      batch[slot] = 4'(slot / count);
    end
    chip_rate = rate;
    window = 8'(epochs);
    batches = 4'((NUM_SLOTS + count - 1) / count);
    $fwrite(log_file, "C %0d %0d %0d", chip_rate, window, batches);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      $fwrite(log_file, " %0d %0d", batch[slot], words[slot]);
    end
    $fdisplay(log_file, "");
  endtask

  // The held enable starts nothing, then it falls
  task automatic expect_no_restart(input string after);
    adc_wait(200);
    if (running) fail({"restarted after ", after, " with the enable still high"});
    @(posedge clk);
    enable = 1'b0;
    $fdisplay(log_file, "E 0");
    adc_wait(10);
  endtask

  // A run that ends by itself after its last window
  task automatic full_run();
    @(posedge clk);
    enable = 1'b1;
    $fdisplay(log_file, "E 1");
    adc_wait(20);
    wait (!running);
    expect_no_restart("its last window");
  endtask

  // A run of about the given length, stopped by dropping the enable
  task automatic run(input int samples);
    @(posedge clk);
    enable = 1'b1;
    $fdisplay(log_file, "E 1");
    adc_wait(samples);
    @(posedge clk);
    enable = 1'b0;
    $fdisplay(log_file, "E 0");
    adc_wait(20);
    if (running) fail("generator still running 20 ADC cycles after the enable fell");
  endtask

  // Two runs cut by a core reset low at exactly one clock edge, with the enable cleared at that
  // edge as the sequencer's is, then a run from sample 0. In the first cycle after the reset the
  // running level must read high, so that the sequencer starts nothing, and it must fall once the
  // generator has stopped. The DAC reads 0 from the fourth ADC edge after the reset edge.
  task automatic case_reset_one();
    configure(32'(64'd511000 * 64'd4294967296 / 64'd20000000) + $urandom_range(1000), 7, 10);
    for (int round = 0; round < 2; round++) begin
      int guard;
      @(posedge clk);
      enable = 1'b1;
      $fdisplay(log_file, "E 1");
      adc_wait(500 + 300 * round + $urandom_range(20));
      @(negedge clk);
      rst_n = 1'b0;
      @(posedge clk);
      enable = 1'b0;
      $fdisplay(log_file, "E 0");
      fork
        begin
          repeat (4) @(posedge adc_clk);
          #1;
          if (dac_i != 0 || dac_q != 0)
            fail($sformatf("DAC %0d, %0d at the fourth ADC edge after the core reset", dac_i, dac_q));
        end
        begin
          @(negedge clk);
          rst_n = 1'b1;
          @(posedge clk);
          if (!running) fail("running level low in the first cycle after the core reset");
          guard = 0;
          while (running && guard < 200) begin
            @(posedge clk);
            guard++;
          end
          if (running) fail("running level still high 200 cycles after the core reset");
        end
      join
      adc_wait(20);
    end
    run(900);
  endtask

  initial begin
    if (!$value$plusargs("log=%s", log_path)) log_path = "cal_gen.log";
    log_file = $fopen(log_path, "w");
    words = '0;
    chip_rate = '0;
    batch = '0;
    window = 8'd10;
    batches = 4'd1;
    repeat (4) @(posedge adc_clk);
    rst_n = 1'b1;
    adc_rst_n = 1'b1;
    adc_wait(10);
    if (running) fail("running without an enable");
    if ($test$plusargs("RESET_ONE")) begin
      case_reset_one();
      $fclose(log_file);
      if (errors == 0) $display("simulation done");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end

    // Fast code, whole runs of three and two batches that stop by themselves
    configure(32'hF000_0000 + $urandom_range(32'h0FFF_FFFF), 5, 10);
    full_run();
    valid_percent = 80;
    configure(32'hE000_0000 + $urandom_range(32'h1FFF_FFFF), 7, 20);
    full_run();

    // Typical chip rate with gaps in the valid strobe, stopped by the enable
    valid_percent = 70;
    configure(32'(64'd511000 * 64'd4294967296 / 64'd20000000) + $urandom_range(1000), 14, 20);
    run(3000);
    valid_percent = 100;

    // Shortest runs
    configure($urandom, 1 + $urandom_range(13), 10);
    run(1);
    run(2);

    // ADC reset in a run: stops at once, and the held enable starts nothing
    configure($urandom, 1 + $urandom_range(13), 10);
    @(posedge clk);
    enable = 1'b1;
    $fdisplay(log_file, "E 1");
    adc_wait(700);
    @(negedge adc_clk);
    adc_rst_n = 1'b0;
    $fdisplay(log_file, "R");
    adc_wait(3);
    @(negedge adc_clk);
    adc_rst_n = 1'b1;
    expect_no_restart("an ADC reset");

    // A run after the reset starts from sample 0
    run(900);

    // Core reset alone: the running level reads high for its first cycles
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!running) fail("running level low in the first cycle after a core reset");
    repeat (4) @(posedge clk);
    if (running) fail("running level high after the core reset settled");

    $fclose(log_file);
    if (errors == 0) $display("simulation done");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
