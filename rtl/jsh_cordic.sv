// Pipelined vectoring CORDIC of the loop processor
//
// One operation enters per cycle and leaves 35 cycles later with its tag.
// Circular mode gives the angle (2^-16 cycle) and the magnitude times the CORDIC
// gain, linear mode gives y / x in 2^-16. Each of the 16 iterations takes two
// pipeline stages, the low and then the high half of its adds on x and y.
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

  localparam int LOW_W = XY_W / 2;
  localparam int HIGH_W = XY_W - LOW_W;

  // Copies of the sign of y
  localparam int COPY_X_LOW = 0;
  localparam int COPY_X_HIGH = 1;
  localparam int COPY_Y_LOW = 2;
  localparam int COPY_Y_HIGH = 3;
  localparam int COPY_Z = 4;
  localparam int COPIES = 5;

  logic                     valid_r     [STAGES+1];
  logic                     linear_r    [STAGES+1];
  logic        [ TAG_W-1:0] tag_r       [STAGES+1];
  logic signed [  XY_W-1:0] x_r         [STAGES+1];
  logic signed [  XY_W-1:0] y_r         [STAGES+1];
  logic signed [   Z_W-1:0] z_r         [STAGES+1];

  // The sign of y steers every bit of the next stage's three adds, some 160
  // gates. Each half word and z read their own registered copy of it, and the
  // keep stops synthesis from joining the copies back into one register.
  (* keep *)logic        [COPIES-1:0] y_negative_r[STAGES+1];

  // Input and half-turn pre-rotation
  logic                     in_valid_r;
  logic                     in_linear_r;
  logic signed [  IN_W-1:0] in_x_r;
  logic signed [  IN_W-1:0] in_y_r;
  logic        [ TAG_W-1:0] in_tag_r;
  logic signed [  XY_W-1:0] x_in;
  logic signed [  XY_W-1:0] y_in;
  logic                     turn_in;
  logic signed [  XY_W-1:0] y_first;

  // The operands are registered before the pre-rotation, because the callers
  // select them with muxes of their own and the negation of y behind those
  // muxes was the latest path of the loop processor.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_linear_r <= i_linear;
      in_x_r <= i_x;
      in_y_r <= i_y;
      in_tag_r <= i_tag;
    end
  end

  always_comb begin
    if (in_linear_r) begin
      x_in = XY_W'(in_x_r);
      y_in = XY_W'(in_y_r);
    end else begin
      x_in = XY_W'(in_x_r) <<< 2;
      y_in = XY_W'(in_y_r) <<< 2;
    end
  end

  assign turn_in = !in_linear_r && x_in < 0;
  assign y_first = turn_in ? -y_in : y_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      linear_r[0] <= in_linear_r;
      tag_r[0] <= in_tag_r;
      y_r[0] <= y_first;
      y_negative_r[0] <= {COPIES{y_first[XY_W-1]}};
      if (turn_in) begin
        x_r[0] <= -x_in;
        z_r[0] <= Z_W'(1 << (Z_W - 1));
      end else begin
        x_r[0] <= x_in;
        z_r[0] <= '0;
      end
    end
  end

  // Iterations, two cycles each. The first cycle adds the low halves of x and y
  // and z, the second the high halves with the registered carries, because one
  // 38-bit ripple add after the sign fan-out left under 150 ps of slack.
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    logic signed [  XY_W-1:0] x_shift;
    logic signed [  XY_W-1:0] y_shift;
    logic signed [   Z_W-1:0] step;
    logic        [COPIES-1:0] negative;
    logic        [  XY_W-1:0] x_operand;
    logic        [  XY_W-1:0] y_operand;
    logic        [   Z_W-1:0] z_operand;
    logic                     x_carry_in;
    logic        [   LOW_W:0] x_low;
    logic        [   LOW_W:0] y_low;
    logic        [HIGH_W-1:0] x_high;
    logic        [HIGH_W-1:0] y_high;

    // First cycle
    logic                     low_valid_r;
    logic                     low_linear_r;
    logic        [ TAG_W-1:0] low_tag_r;
    logic        [   LOW_W:0] x_low_r;
    logic        [   LOW_W:0] y_low_r;
    logic        [HIGH_W-1:0] x_high_r;
    logic        [HIGH_W-1:0] y_high_r;
    logic        [HIGH_W-1:0] x_high_operand_r;
    logic        [HIGH_W-1:0] y_high_operand_r;
    logic signed [   Z_W-1:0] z_next_r;

    assign x_shift = x_r[i] >>> i;
    assign y_shift = y_r[i] >>> i;
    assign step = linear_r[i] ? Z_W'(1 << (16 - i)) : CORDIC_ATAN[i];
    assign negative = y_negative_r[i];

    // Add or subtract as a + (b ^ s) + s, so that the low and high halves of
    // the inverted operand can take different copies of the same sign s. In
    // linear mode x keeps its value.
    assign x_operand = linear_r[i] ? '0 :
        y_shift ^ {{HIGH_W{negative[COPY_X_HIGH]}}, {LOW_W{negative[COPY_X_LOW]}}};
    assign y_operand = x_shift ^ ~{{HIGH_W{negative[COPY_Y_HIGH]}}, {LOW_W{negative[COPY_Y_LOW]}}};
    assign z_operand = step ^ {Z_W{negative[COPY_Z]}};
    assign x_carry_in = !linear_r[i] && negative[COPY_X_LOW];

    assign x_low = {1'b0, x_r[i][LOW_W-1:0]} + {1'b0, x_operand[LOW_W-1:0]} +
        (LOW_W + 1)'(x_carry_in);
    assign y_low = {1'b0, y_r[i][LOW_W-1:0]} + {1'b0, y_operand[LOW_W-1:0]} +
        (LOW_W + 1)'(!negative[COPY_Y_LOW]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        low_valid_r <= 1'b0;
      end else begin
        low_valid_r <= valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[i]) begin
        low_linear_r <= linear_r[i];
        low_tag_r <= tag_r[i];
        x_low_r <= x_low;
        y_low_r <= y_low;
        x_high_r <= x_r[i][XY_W-1:LOW_W];
        y_high_r <= y_r[i][XY_W-1:LOW_W];
        x_high_operand_r <= x_operand[XY_W-1:LOW_W];
        y_high_operand_r <= y_operand[XY_W-1:LOW_W];
        z_next_r <= z_r[i] + z_operand + Z_W'(negative[COPY_Z]);
      end
    end

    // Second cycle
    assign x_high = x_high_r + x_high_operand_r + HIGH_W'(x_low_r[LOW_W]);
    assign y_high = y_high_r + y_high_operand_r + HIGH_W'(y_low_r[LOW_W]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i+1] <= 1'b0;
      end else begin
        valid_r[i+1] <= low_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (low_valid_r) begin
        linear_r[i+1] <= low_linear_r;
        tag_r[i+1] <= low_tag_r;
        x_r[i+1] <= {x_high, x_low_r[LOW_W-1:0]};
        y_r[i+1] <= {y_high, y_low_r[LOW_W-1:0]};
        z_r[i+1] <= z_next_r;
        y_negative_r[i+1] <= {COPIES{y_high[HIGH_W-1]}};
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
  logic reset_done;

  // Only the reset edge itself matters to these properties
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pre-rotation leaves x non-negative, and the iterations keep it so
  a_x_positive :
  assert property (@(posedge i_clk) disable iff (!reset_done) valid_r[STAGES] |-> x_r[STAGES] >= 0);

  // Every copy agrees with the sign of the word it stands for
  for (genvar i = 0; i <= STAGES; i++) begin : g_copy_check
    a_sign_copies :
    assert property (@(posedge i_clk) disable iff (!reset_done)
        valid_r[i] |-> y_negative_r[i] == {COPIES{y_r[i][XY_W-1]}});
  end
`endif

endmodule
