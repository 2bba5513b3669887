// Shared CORDIC and multiplier of the loop processor
//
// The step modules issue at fixed steps and never in the same cycle, so we
// pass on whichever request is valid. CORDIC results are held here by tag.
// Multiplier results go straight back to the step modules, which hold their
// own by tag.
module jsh_loop_units
  import jsh_pkg::*;
  import jsh_loop_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_filter_cordic_valid,
    input  logic                      i_filter_cordic_linear,
    input  logic signed [  MAG_W-1:0] i_filter_cordic_x,
    input  logic signed [  MAG_W-1:0] i_filter_cordic_y,
    input  logic        [   CT_W-1:0] i_filter_cordic_tag,
    input  logic                      i_cal_cordic_valid,
    input  logic                      i_cal_cordic_linear,
    input  logic signed [  MAG_W-1:0] i_cal_cordic_x,
    input  logic signed [  MAG_W-1:0] i_cal_cordic_y,
    input  logic        [   CT_W-1:0] i_cal_cordic_tag,
    input  logic                      i_filter_mul_valid,
    input  logic signed [       21:0] i_filter_mul_a,
    input  logic        [       15:0] i_filter_mul_m,
    input  logic        [        4:0] i_filter_mul_shift,
    input  logic        [   MT_W-1:0] i_filter_mul_tag,
    input  logic                      i_cn0_mul_valid,
    input  logic signed [       21:0] i_cn0_mul_a,
    input  logic        [       15:0] i_cn0_mul_m,
    input  logic        [        4:0] i_cn0_mul_shift,
    input  logic        [   MT_W-1:0] i_cn0_mul_tag,
    input  logic                      i_cal_mul_valid,
    input  logic signed [       21:0] i_cal_mul_a,
    input  logic        [       15:0] i_cal_mul_m,
    input  logic        [        4:0] i_cal_mul_shift,
    input  logic        [   MT_W-1:0] i_cal_mul_tag,
    output logic                      o_cordic_valid,
    output logic signed [       15:0] o_theta_p,
    output logic signed [       15:0] o_theta_h,
    output logic signed [       15:0] o_theta_s,
    output logic        [  MAG_W-1:0] o_mag_p,
    output logic        [  MAG_W-1:0] o_mag_e,
    output logic        [  MAG_W-1:0] o_mag_l,
    output logic        [  MAG_W-1:0] o_mag_n,
    output logic signed [       17:0] o_ratio,
    output logic                      o_mul_valid,
    output logic        [   MT_W-1:0] o_mul_tag,
    output logic signed [ACC48_W-1:0] o_mul_p
);

  // CORDIC
  logic cordic_valid;
  logic cordic_linear;
  logic signed [MAG_W-1:0] cordic_x;
  logic signed [MAG_W-1:0] cordic_y;
  logic [CT_W-1:0] cordic_tag;
  logic [CT_W-1:0] cordic_out_tag;
  logic signed [15:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;
  logic signed [17:0] cordic_ratio;

  always_comb begin
    cordic_valid  = i_filter_cordic_valid | i_cal_cordic_valid;
    cordic_linear = i_filter_cordic_linear;
    cordic_x      = i_filter_cordic_x;
    cordic_y      = i_filter_cordic_y;
    cordic_tag    = i_filter_cordic_tag;
    if (i_cal_cordic_valid) begin
      cordic_linear = i_cal_cordic_linear;
      cordic_x      = i_cal_cordic_x;
      cordic_y      = i_cal_cordic_y;
      cordic_tag    = i_cal_cordic_tag;
    end
  end

  jsh_cordic #(
      .TAG_W(CT_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (cordic_valid),
      .i_linear(cordic_linear),
      .i_x     (cordic_x),
      .i_y     (cordic_y),
      .i_tag   (cordic_tag),
      .o_valid (o_cordic_valid),
      .o_tag   (cordic_out_tag),
      .o_angle (cordic_angle),
      .o_mag   (cordic_mag),
      .o_ratio (cordic_ratio)
  );

  always_ff @(posedge i_clk) begin
    if (o_cordic_valid) begin
      case (cordic_out_tag)
        CT_P: begin
          o_theta_p <= cordic_angle;
          o_mag_p   <= cordic_mag;
        end
        CT_E: o_mag_e <= cordic_mag;
        CT_L: o_mag_l <= cordic_mag;
        CT_N: o_mag_n <= cordic_mag;
        CT_H: o_theta_h <= cordic_angle;
        CT_S: o_theta_s <= cordic_angle;
        default: o_ratio <= cordic_ratio;
      endcase
    end
  end

  // Multiplier
  logic mul_valid;
  logic signed [21:0] mul_a;
  logic [15:0] mul_m;
  logic [4:0] mul_shift;
  logic [MT_W-1:0] mul_tag;

  always_comb begin
    mul_valid = i_filter_mul_valid | i_cn0_mul_valid | i_cal_mul_valid;
    mul_a     = i_filter_mul_a;
    mul_m     = i_filter_mul_m;
    mul_shift = i_filter_mul_shift;
    mul_tag   = i_filter_mul_tag;
    if (i_cn0_mul_valid) begin
      mul_a     = i_cn0_mul_a;
      mul_m     = i_cn0_mul_m;
      mul_shift = i_cn0_mul_shift;
      mul_tag   = i_cn0_mul_tag;
    end else if (i_cal_mul_valid) begin
      mul_a     = i_cal_mul_a;
      mul_m     = i_cal_mul_m;
      mul_shift = i_cal_mul_shift;
      mul_tag   = i_cal_mul_tag;
    end
  end

  jsh_loop_mul #(
      .TAG_W(MT_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    (mul_a),
      .i_m    (mul_m),
      .i_shift(mul_shift),
      .i_tag  (mul_tag),
      .o_valid(o_mul_valid),
      .o_tag  (o_mul_tag),
      .o_p    (o_mul_p)
  );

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

  a_one_cordic_issue :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      !(i_filter_cordic_valid && i_cal_cordic_valid));

  a_one_mul_issue :
  assert property (@(posedge i_clk) disable iff (!reset_done) $onehot0(
      {i_filter_mul_valid, i_cn0_mul_valid, i_cal_mul_valid}
  ));
`endif

endmodule
