// Single-port RAM wrapper in flops and in each macro shape
module tb_ram_sp;

  localparam int CONFIGS = 4;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];

  ram_sp_check #(
      .DEPTH(64),
      .WIDTH(24)
  ) u_flops (
      .i_clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  ram_sp_check #(
      .DEPTH(300),
      .WIDTH(20)
  ) u_256x32 (
      .i_clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  ram_sp_check #(
      .DEPTH(512),
      .WIDTH(72)
  ) u_256x64 (
      .i_clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  ram_sp_check #(
      .DEPTH(4096),
      .WIDTH(40)
  ) u_2048x39 (
      .i_clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", total);
      $fatal(1, "ram_sp");
    end
  end

endmodule
