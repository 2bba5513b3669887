// Synchronous FIFO in flops and over RAM
module tb_sync_fifo;

  localparam int CONFIGS = 6;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];

  sync_fifo_check #(
      .DEPTH(2),
      .WIDTH(8)
  ) u_flops_2 (
      .i_clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  sync_fifo_check #(
      .DEPTH(5),
      .WIDTH(33)
  ) u_flops_5 (
      .i_clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  sync_fifo_check #(
      .DEPTH  (4),
      .WIDTH  (8),
      .USE_RAM(1'b1)
  ) u_ram_4 (
      .i_clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  sync_fifo_check #(
      .DEPTH  (16),
      .WIDTH  (20),
      .USE_RAM(1'b1)
  ) u_ram_16 (
      .i_clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  sync_fifo_check #(
      .DEPTH  (128),
      .WIDTH  (450),
      .USE_RAM(1'b1),
      .CYCLES (20000)
  ) u_ram_events (
      .i_clk(clk),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  sync_fifo_check #(
      .DEPTH  (512),
      .WIDTH  (64),
      .USE_RAM(1'b1),
      .CYCLES (30000)
  ) u_ram_records (
      .i_clk(clk),
      .o_done(done[5]),
      .o_errors(errors[5])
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
      $fatal(1, "sync_fifo");
    end
  end

endmodule
