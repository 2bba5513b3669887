// Pipelined vectoring CORDIC of the loop processor
//
// One operation enters per cycle and leaves 19 cycles later with its tag.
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

  // Iterations
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    logic signed [  XY_W-1:0] x_shift;
    logic signed [  XY_W-1:0] y_shift;
    logic signed [   Z_W-1:0] step;
    logic        [COPIES-1:0] negative;
    logic        [  XY_W-1:0] x_operand;
    logic        [  XY_W-1:0] y_operand;
    logic        [   Z_W-1:0] z_operand;
    logic signed [  XY_W-1:0] x_next;
    logic signed [  XY_W-1:0] y_next;
    logic signed [   Z_W-1:0] z_next;

    assign x_shift   = x_r[i] >>> i;
    assign y_shift   = y_r[i] >>> i;
    assign step      = linear_r[i] ? Z_W'(1 << (16 - i)) : CORDIC_ATAN[i];
    assign negative  = y_negative_r[i];

    // Add or subtract as a + (b ^ s) + s, so that the low and high halves of
    // the inverted operand can take different copies of the same sign s
    assign x_operand = y_shift ^ {{HIGH_W{negative[COPY_X_HIGH]}}, {LOW_W{negative[COPY_X_LOW]}}};
    assign y_operand = x_shift ^ ~{{HIGH_W{negative[COPY_Y_HIGH]}}, {LOW_W{negative[COPY_Y_LOW]}}};
    assign z_operand = step ^ {Z_W{negative[COPY_Z]}};

    assign x_next    = x_r[i] + x_operand + XY_W'(negative[COPY_X_LOW]);
    assign y_next    = y_r[i] + y_operand + XY_W'(!negative[COPY_Y_LOW]);
    assign z_next    = z_r[i] + z_operand + Z_W'(negative[COPY_Z]);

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
        tag_r[i+1] <= tag_r[i];
        x_r[i+1] <= linear_r[i] ? x_r[i] : x_next;
        y_r[i+1] <= y_next;
        z_r[i+1] <= z_next;
        y_negative_r[i+1] <= {COPIES{y_next[XY_W-1]}};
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

  // Every copy agrees with the sign of the word it stands for
  for (genvar i = 0; i <= STAGES; i++) begin : g_copy_check
    a_sign_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] |-> y_negative_r[i] == {COPIES{y_r[i][XY_W-1]}});
  end
`endif

endmodule
