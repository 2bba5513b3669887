// Level synchronizer
module jsh_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  // Each bit is synchronized on its own, so a multi-bit input must be Gray
  // coded or held stable long enough for the slowest bit to settle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_data};
    end
  end

  assign o_data = stage_r[STAGES-1];

  // Parameter checks
  if (STAGES < 2) begin : g_bad_stages
    $error("jsh_sync needs at least two stages");
  end

endmodule
