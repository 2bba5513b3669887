// Reset history for the assertions of a module

// Only assertion sections instantiate this module, so synthesis skips the
// whole file and never finds it unused
`ifndef SYNTHESIS
module jsh_reset_seen (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_reset_done,
    output logic o_past_valid
);

  // No reset, since the history records the reset itself
  logic [1:0] history_r;

  always_ff @(posedge i_clk) history_r <= {history_r[0], i_rst_n};

  // Properties are off at a reset edge, whose sampled values are taken in
  // reset, and those over two edges or more also at the edge after it, whose
  // past values date from before the reset
  assign o_reset_done = i_rst_n && history_r[0];
  assign o_past_valid = o_reset_done && history_r[1];

endmodule
`endif
