// Library modules in the configurations the units use, for lint and elaboration
module lint_top (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_adc_clk,
    input  logic         i_adc_rst_n,
    input  logic [ 15:0] i_control,
    input  logic [ 14:0] i_addr,
    input  logic [531:0] i_data,
    output logic [531:0] o_ram_sp,
    output logic [531:0] o_ram_1r1w,
    output logic [531:0] o_fifo,
    output logic [ 33:0] o_flags
);

  // Single-port RAMs
  logic [23:0] sp_flops;
  logic [19:0] sp_256x32;
  logic [63:0] sp_256x64;
  logic [15:0] sp_2048x39;

  jsh_ram_sp #(
      .DEPTH(64),
      .WIDTH(24)
  ) u_sp_flops (
      .i_clk  (i_clk),
      .i_en   (i_control[0]),
      .i_we   (i_control[1]),
      .i_addr (i_addr[5:0]),
      .i_wdata(i_data[23:0]),
      .o_rdata(sp_flops)
  );

  jsh_ram_sp #(
      .DEPTH(300),
      .WIDTH(20)
  ) u_sp_256x32 (
      .i_clk  (i_clk),
      .i_en   (i_control[0]),
      .i_we   (i_control[1]),
      .i_addr (i_addr[8:0]),
      .i_wdata(i_data[19:0]),
      .o_rdata(sp_256x32)
  );

  jsh_ram_sp #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_sp_256x64 (
      .i_clk  (i_clk),
      .i_en   (i_control[0]),
      .i_we   (i_control[1]),
      .i_addr (i_addr[7:0]),
      .i_wdata(i_data[63:0]),
      .o_rdata(sp_256x64)
  );

  jsh_ram_sp #(
      .DEPTH(20480),
      .WIDTH(16)
  ) u_sp_2048x39 (
      .i_clk  (i_clk),
      .i_en   (i_control[0]),
      .i_we   (i_control[1]),
      .i_addr (i_addr[14:0]),
      .i_wdata(i_data[15:0]),
      .o_rdata(sp_2048x39)
  );

  assign o_ram_sp = 532'({sp_flops, sp_256x32, sp_256x64, sp_2048x39} ^ i_data[123:0]);

  // 1R1W RAMs
  logic [ 39:0] rf_flops;
  logic [531:0] rf_64x64;
  logic [ 63:0] rf_128x64;

  jsh_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(40)
  ) u_rf_flops (
      .i_clk  (i_clk),
      .i_we   (i_control[2]),
      .i_waddr(i_addr[4:0]),
      .i_wdata(i_data[39:0]),
      .i_re   (i_control[3]),
      .i_raddr(i_addr[9:5]),
      .o_rdata(rf_flops)
  );

  jsh_ram_1r1w #(
      .DEPTH(48),
      .WIDTH(532)
  ) u_rf_64x64 (
      .i_clk  (i_clk),
      .i_we   (i_control[2]),
      .i_waddr(i_addr[5:0]),
      .i_wdata(i_data),
      .i_re   (i_control[3]),
      .i_raddr(i_addr[11:6]),
      .o_rdata(rf_64x64)
  );

  jsh_ram_1r1w #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_rf_128x64 (
      .i_clk  (i_clk),
      .i_we   (i_control[2]),
      .i_waddr(i_addr[8:0]),
      .i_wdata(i_data[63:0]),
      .i_re   (i_control[3]),
      .i_raddr(i_addr[14:6]),
      .o_rdata(rf_128x64)
  );

  assign o_ram_1r1w = rf_64x64 ^ 532'({rf_flops, rf_128x64});

  // FIFOs
  logic [ 32:0] fifo_flops;
  logic [ 63:0] fifo_records;
  logic [449:0] fifo_events;
  logic [  9:0] fifo_async;
  logic [  2:0] count_flops;
  logic [  9:0] count_records;
  logic [  7:0] count_events;
  logic [  3:0] ready;
  logic [  3:0] valid;
  logic [  3:0] async_flags;

  jsh_sync_fifo #(
      .DEPTH(5),
      .WIDTH(33)
  ) u_fifo_flops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_control[4]),
      .i_data (i_data[32:0]),
      .o_ready(ready[0]),
      .o_valid(valid[0]),
      .o_data (fifo_flops),
      .i_ready(i_control[5]),
      .o_count(count_flops)
  );

  jsh_sync_fifo #(
      .DEPTH  (512),
      .WIDTH  (64),
      .USE_RAM(1'b1)
  ) u_fifo_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_control[6]),
      .i_data (i_data[63:0]),
      .o_ready(ready[1]),
      .o_valid(valid[1]),
      .o_data (fifo_records),
      .i_ready(i_control[7]),
      .o_count(count_records)
  );

  jsh_sync_fifo #(
      .DEPTH  (128),
      .WIDTH  (450),
      .USE_RAM(1'b1)
  ) u_fifo_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_control[8]),
      .i_data (i_data[449:0]),
      .o_ready(ready[2]),
      .o_valid(valid[2]),
      .o_data (fifo_events),
      .i_ready(i_control[9]),
      .o_count(count_events)
  );

  logic adc_rst_n_r;

  always_ff @(posedge i_adc_clk) begin
    adc_rst_n_r <= i_adc_rst_n;
  end

  jsh_async_fifo #(
      .DEPTH(16),
      .WIDTH(10)
  ) u_fifo_async (
      .i_wclk       (i_adc_clk),
      .i_wrst_n     (i_adc_rst_n && adc_rst_n_r),
      .i_wsync_rst_n(adc_rst_n_r),
      .i_wvalid     (i_control[10]),
      .i_wdata      (i_data[9:0]),
      .o_wready     (ready[3]),
      .o_wfull      (async_flags[0]),
      .o_wflush     (async_flags[1]),
      .i_rclk       (i_clk),
      .i_rrst_n     (i_rst_n),
      .o_rvalid     (valid[3]),
      .o_rdata      (fifo_async),
      .i_rready     (i_control[11]),
      .o_rempty     (async_flags[2]),
      .o_rflush     (async_flags[3])
  );

  assign o_fifo = {fifo_events, fifo_async, fifo_flops, 39'(0)} ^ {468'(0), fifo_records};

  // Synchronizer
  logic [3:0] synced;

  jsh_sync #(
      .WIDTH (4),
      .STAGES(3)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_control[15:12]),
      .o_data (synced)
  );

  assign o_flags = {
    count_flops,
    count_records,
    count_events,
    ready,
    valid,
    async_flags,
    synced[0] ^ synced[1] ^ synced[2] ^ synced[3]
  };

endmodule
