// Level synchronizer: latency, reset value and every input bit carried
module tb_sync;

  localparam int WIDTH = 5;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam logic [WIDTH-1:0] RESET_VALUE = 5'b10110;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic [WIDTH-1:0] data;
  logic [WIDTH-1:0] out2;
  logic [WIDTH-1:0] out3;

  jsh_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_two (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (data),
      .o_data (out2)
  );

  jsh_sync #(
      .WIDTH (WIDTH),
      .STAGES(3)
  ) u_three (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (data),
      .o_data (out3)
  );

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    logic [WIDTH-1:0] history[$];
    logic [WIDTH-1:0] seen_high;
    logic [WIDTH-1:0] seen_low;
    int errors;
    errors = 0;
    seen_high = '0;
    seen_low = '0;
    rst_n = 1'b0;
    data = '1;
    repeat (4) @(negedge clk);
    if (out2 !== RESET_VALUE || out3 !== '0) begin
      errors++;
      $error("reset values %b %b", out2, out3);
    end
    rst_n = 1'b1;

    // After reset the outputs follow the input two and three edges late
    for (int cycle = 0; cycle < 5000; cycle++) begin
      data = WIDTH'($urandom());
      history.push_front(data);
      @(negedge clk);
      if (cycle >= 1 && out2 !== history[1]) begin
        errors++;
        $error("two stages: %b, expected %b", out2, history[1]);
      end
      if (cycle >= 2 && out3 !== history[2]) begin
        errors++;
        $error("three stages: %b, expected %b", out3, history[2]);
      end
      seen_high |= out2;
      seen_low |= ~out2;
      if (history.size() > 4) void'(history.pop_back());
    end

    // A reset in mid-stream returns the reset value at once
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (out2 !== RESET_VALUE || out3 !== '0) begin
      errors++;
      $error("mid-stream reset values %b %b", out2, out3);
    end
    if (seen_high !== '1 || seen_low !== '1) begin
      errors++;
      $error("not every bit toggled");
    end

    if (errors == 0) begin
      $display("PASS");
      $finish;

    end else begin

      $display("FAIL: %0d errors", errors);

      $fatal(1, "sync");

    end
  end

endmodule
