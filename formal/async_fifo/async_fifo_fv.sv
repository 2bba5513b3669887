// Async FIFO of four entries between two free clocks, with resets of either side in traffic
module async_fifo_fv (
    input logic wclk,
    input logic rclk,
    input logic wreset,
    input logic rreset,
    input logic wvalid,
    input logic rready
);

  localparam int DEPTH = 4;
  localparam int WIDTH = 5;

  // Each side is reset at its first edge and then whenever the environment asks
  logic wstarted = 1'b0;
  logic rstarted = 1'b0;
  logic wreset_r = 1'b0;
  logic rreset_r = 1'b0;
  logic wrst_n;
  logic rrst_n;

  always_ff @(posedge wclk) begin
    wstarted <= 1'b1;
    wreset_r <= wreset;
  end
  always_ff @(posedge rclk) begin
    rstarted <= 1'b1;
    rreset_r <= rreset;
  end
  assign wrst_n = wstarted && !wreset_r;
  assign rrst_n = rstarted && !rreset_r;

  // The writer sends its sequence number since the last flush
  logic [WIDTH-1:0] sent_r;
  logic [WIDTH-1:0] received_r;
  logic wready;
  logic wfull;
  logic wflush;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic rempty;
  logic rflush;

  jsh_async_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_wclk  (wclk),
      .i_wrst_n(wrst_n),
      .i_wvalid(wvalid),
      .i_wdata (sent_r),
      .o_wready(wready),
      .o_wfull (wfull),
      .o_wflush(wflush),
      .i_rclk  (rclk),
      .i_rrst_n(rrst_n),
      .o_rvalid(rvalid),
      .o_rdata (rdata),
      .i_rready(rready),
      .o_rempty(rempty),
      .o_rflush(rflush)
  );

  always_ff @(posedge wclk) begin
    if (wflush) sent_r <= '0;
    else if (wvalid && wready) sent_r <= sent_r + 1'b1;
  end

  always_ff @(posedge rclk) begin
    if (rflush) received_r <= '0;
    else if (rvalid && rready) received_r <= received_r + 1'b1;
  end

  // Every word read is the next one written since the flush: none lost, repeated or reordered
  a_in_order :
  assert property (@(posedge rclk) !rstarted || !(rvalid && rready) || rdata == received_r);

  // Reachability: a full FIFO, and words read after a write-side reset
  logic wrapped = 1'b0;
  logic flushed = 1'b0;
  always_ff @(posedge wclk) if (!wrst_n && wstarted) flushed <= 1'b1;
  always_ff @(posedge rclk) if (flushed && rvalid && rready && rdata == 5'd2) wrapped <= 1'b1;

  c_full :
  cover property (@(posedge wclk) wstarted && wfull);
  c_read_after_flush :
  cover property (@(posedge rclk) wrapped);

endmodule
