// jsh_fft in the correlator's configurations (a forward and two inverse
// builds) and one other width and scale, for lint and synthesis elaboration
module fft_lint_top (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [15:0] i_re,
    input  logic [15:0] i_im,
    output logic [ 3:0] o_valid,
    output logic [119:0] o_data,
    output logic [39:0] o_index,
    output logic [ 3:0] o_last
);

  logic signed [15:0] re[3];
  logic signed [15:0] im[3];

  jsh_fft #(
      .INVERSE(1'b0)
  ) u_fwd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re   (i_re),
      .i_im   (i_im),
      .o_valid(o_valid[0]),
      .o_re   (re[0]),
      .o_im   (im[0]),
      .o_index(o_index[9:0]),
      .o_last (o_last[0])
  );

  jsh_fft #(
      .INVERSE(1'b1),
      .SCALE  (10'h3E0)
  ) u_inv (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_valid[0]),
      .i_re   (re[0]),
      .i_im   (im[0]),
      .o_valid(o_valid[1]),
      .o_re   (re[1]),
      .o_im   (im[1]),
      .o_index(o_index[19:10]),
      .o_last (o_last[1])
  );

  jsh_fft #(
      .INVERSE(1'b1),
      .SCALE  (10'h000)
  ) u_inv_plain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re   (i_re),
      .i_im   (i_im),
      .o_valid(o_valid[2]),
      .o_re   (re[2]),
      .o_im   (im[2]),
      .o_index(o_index[29:20]),
      .o_last (o_last[2])
  );

  logic signed [11:0] narrow_re;
  logic signed [11:0] narrow_im;

  jsh_fft #(
      .INVERSE(1'b0),
      .DATA_W (12),
      .SCALE  (10'h155)
  ) u_narrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re   (i_re[11:0]),
      .i_im   (i_im[11:0]),
      .o_valid(o_valid[3]),
      .o_re   (narrow_re),
      .o_im   (narrow_im),
      .o_index(o_index[39:30]),
      .o_last (o_last[3])
  );

  assign o_data = {re[2], im[2], re[1], im[1], narrow_re, narrow_im, re[0], im[0]};

endmodule
