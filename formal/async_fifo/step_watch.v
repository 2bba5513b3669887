// Both clocks as they were one global step ago, for the induction harness
module step_watch (input wclk, input rclk, output reg wclk_r, output reg rclk_r);
  (* gclk *) reg global_clock;
  always @(posedge global_clock) begin
    wclk_r <= wclk;
    rclk_r <= rclk;
  end
endmodule
