// Pipelined vectoring CORDIC of the loop processor
//
// One operation enters per cycle and leaves LATENCY cycles later with its tag.
// Circular mode gives the angle (2^-16 cycle) and the magnitude times the CORDIC
// gain, linear mode gives y / x in 2^-16. Each of the 16 iteration stages holds
// one add on each of x, y and z.
module jsh_cordic #(
    parameter  int TAG_W  = 3,
    localparam int IN_W   = 36,
    localparam int XY_W   = 38,
    localparam int Z_W    = 20,
    localparam int STAGES = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic                    i_linear,
    input  logic signed [ IN_W-1:0] i_x,
    input  logic signed [ IN_W-1:0] i_y,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic        [TAG_W-1:0] o_tag,
    output logic signed [     15:0] o_angle,
    output logic        [ IN_W-1:0] o_mag,
    output logic signed [     17:0] o_ratio
);

  import jsh_loop_tables_pkg::CORDIC_ATAN;

  logic                    valid_r [STAGES+1];
  logic                    linear_r[STAGES+1];
  logic        [TAG_W-1:0] tag_r   [STAGES+1];
  logic signed [ XY_W-1:0] x_r     [STAGES+1];
  logic signed [ XY_W-1:0] y_r     [STAGES+1];
  logic signed [  Z_W-1:0] z_r     [STAGES+1];

  // Input and half-turn pre-rotation
  logic signed [ XY_W-1:0] x_in;
  logic signed [ XY_W-1:0] y_in;

  always_comb begin
    if (i_linear) begin
      x_in = XY_W'(i_x);
      y_in = XY_W'(i_y);
    end else begin
      x_in = XY_W'(i_x) <<< 2;
      y_in = XY_W'(i_y) <<< 2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      linear_r[0] <= i_linear;
      tag_r[0]    <= i_tag;
      if (!i_linear && x_in < 0) begin
        x_r[0] <= -x_in;
        y_r[0] <= -y_in;
        z_r[0] <= Z_W'(1 << (Z_W - 1));
      end else begin
        x_r[0] <= x_in;
        y_r[0] <= y_in;
        z_r[0] <= '0;
      end
    end
  end

  // Iterations
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    logic signed [XY_W-1:0] x_shift;
    logic signed [XY_W-1:0] y_shift;
    logic signed [ Z_W-1:0] step;

    assign x_shift = x_r[i] >>> i;
    assign y_shift = y_r[i] >>> i;
    assign step    = linear_r[i] ? Z_W'(1 << (16 - i)) : CORDIC_ATAN[i];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i+1] <= 1'b0;
      end else begin
        valid_r[i+1] <= valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[i]) begin
        linear_r[i+1] <= linear_r[i];
        tag_r[i+1]    <= tag_r[i];
        if (y_r[i] >= 0) begin
          x_r[i+1] <= linear_r[i] ? x_r[i] : x_r[i] + y_shift;
          y_r[i+1] <= y_r[i] - x_shift;
          z_r[i+1] <= z_r[i] + step;
        end else begin
          x_r[i+1] <= linear_r[i] ? x_r[i] : x_r[i] - y_shift;
          y_r[i+1] <= y_r[i] + x_shift;
          z_r[i+1] <= z_r[i] - step;
        end
      end
    end
  end

  // Output rounding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r[STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES]) begin
      o_tag   <= tag_r[STAGES];
      o_angle <= 16'((z_r[STAGES] + Z_W'(8)) >>> 4);
      o_mag   <= IN_W'(x_r[STAGES] >>> 2);
      o_ratio <= z_r[STAGES][17:0];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Pre-rotation leaves x non-negative, and the iterations keep it so
  a_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES] |-> x_r[STAGES] >= 0);
`endif

endmodule
