// Shared multiplier of the loop processor: (a x m x 2^8) >>> s, exact in 48 bits
module jsh_loop_mul #(
    parameter  int TAG_W = 4,
    localparam int A_W   = 22,
    localparam int P_W   = 48
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [  A_W-1:0] i_a,
    input  logic        [     15:0] i_m,
    input  logic        [      4:0] i_shift,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic        [TAG_W-1:0] o_tag,
    output logic signed [  P_W-1:0] o_p
);

  localparam int PART_W = A_W + 9;
  localparam int PROD_W = A_W + 17;

  logic [3:0] valid_r;
  logic [TAG_W-1:0] tag_r[3];
  logic [4:0] shift_r[3];

  // Operands
  logic signed [A_W-1:0] a_r;
  logic [15:0] m_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_r        <= i_a;
      m_r        <= i_m;
      tag_r[0]   <= i_tag;
      shift_r[0] <= i_shift;
    end
  end

  // Byte partial products
  logic signed [PART_W-1:0] part_lo_r;
  logic signed [PART_W-1:0] part_hi_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      part_lo_r  <= a_r * $signed({1'b0, m_r[7:0]});
      part_hi_r  <= a_r * $signed({1'b0, m_r[15:8]});
      tag_r[1]   <= tag_r[0];
      shift_r[1] <= shift_r[0];
    end
  end

  // Product
  logic signed [PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      prod_r     <= (PROD_W'(part_hi_r) <<< 8) + PROD_W'(part_lo_r);
      tag_r[2]   <= tag_r[1];
      shift_r[2] <= shift_r[1];
    end
  end

  // Scale
  logic signed [P_W-1:0] scaled;

  assign scaled  = (P_W'(prod_r) <<< 8) >>> shift_r[2];

  assign o_valid = valid_r[3];

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      o_p   <= scaled;
      o_tag <= tag_r[2];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic past_valid;

  // Every property here looks back past the edge after the reset
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(),
      .o_past_valid(past_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_latency :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_valid |-> $past(i_valid, 4));
`endif

endmodule
