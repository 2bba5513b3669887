// Twiddle pass PASS of jsh_fft: multiplies the sample at position B + qD + n
// of each block of M = 1024 / 4^PASS by W[(n x r(q)) x 4^PASS], with D = M / 4
// and r = 0, 2, 1, 3. Four registered steps: index
// and octant, table and sign, four products, sum and rounding.
module jsh_fft_twiddle #(
    parameter bit INVERSE = 1'b0,
    parameter int DATA_W = 16,
    parameter int PASS = 0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    output logic                     o_valid,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic                     o_ovf
);

  localparam int LOG_D = 8 - 2 * PASS;
  localparam int POS_W = LOG_D + 2;
  localparam int NR_W = LOG_D + 2;
  localparam int TW_W = 16;
  localparam int ACC_W = DATA_W + TW_W + 1;
  localparam int FRAC = 14;
  localparam logic signed [ACC_W-1:0] HALF = ACC_W'(1 << (FRAC - 1));

  logic [3:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  // Position in the block of M
  logic [POS_W-1:0] pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else if (i_valid) begin
      pos_r <= pos_r + 1'b1;
    end
  end

  // Step 1: index e = (n x r(q)) x 4^PASS, folded onto the octant
  logic [LOG_D-1:0] n;
  logic [1:0] q;
  logic [NR_W-1:0] nr;
  logic [9:0] e;
  logic [7:0] rest;
  logic fold;
  logic [7:0] addr;

  assign n = pos_r[LOG_D-1:0];
  assign q = pos_r[POS_W-1:LOG_D];

  always_comb begin
    unique case (q)
      2'd0: nr = '0;
      2'd1: nr = NR_W'(n) << 1;
      2'd2: nr = NR_W'(n);
      default: nr = NR_W'(n) + (NR_W'(n) << 1);
    endcase
  end

  assign e = 10'(nr) << (2 * PASS);
  assign rest = e[7:0];
  assign fold = rest[7];
  // the mirror entry 256 - rest is -rest modulo 256
  assign addr = fold ? -rest : rest;

  logic [7:0] addr_r;
  logic fold_r;
  logic [1:0] quad_r;
  logic signed [DATA_W-1:0] a_re_r;
  logic signed [DATA_W-1:0] a_im_r;

  always_ff @(posedge i_clk) begin
    addr_r <= addr;
    fold_r <= fold;
    quad_r <= e[9:8];
    a_re_r <= i_re;
    a_im_r <= i_im;
  end

  // Step 2: table, octant swap and quadrant sign
  logic [14:0] rom_cos;
  logic [14:0] rom_sin;
  logic signed [TW_W-1:0] c0;
  logic signed [TW_W-1:0] s0;
  logic signed [TW_W-1:0] c_tw;
  logic signed [TW_W-1:0] s_tw;

  jsh_fft_twiddle_rom u_rom (
      .i_addr(addr_r),
      .o_cos (rom_cos),
      .o_sin (rom_sin)
  );

  assign c0 = fold_r ? TW_W'(rom_sin) : TW_W'(rom_cos);
  assign s0 = fold_r ? TW_W'(rom_cos) : TW_W'(rom_sin);

  always_comb begin
    unique case (quad_r)
      2'd0: begin
        c_tw = c0;
        s_tw = s0;
      end
      2'd1: begin
        c_tw = -s0;
        s_tw = c0;
      end
      2'd2: begin
        c_tw = -c0;
        s_tw = -s0;
      end
      default: begin
        c_tw = s0;
        s_tw = -c0;
      end
    endcase
  end

  // Each product takes its own copy of both operands, kept apart in synthesis,
  // so no register bit drives more than one multiplier
  (* keep *) logic signed [TW_W-1:0] c_r[2];
  (* keep *) logic signed [TW_W-1:0] s_r[2];
  (* keep *) logic signed [DATA_W-1:0] b_re_r[2];
  (* keep *) logic signed [DATA_W-1:0] b_im_r[2];

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < 2; copy++) begin
      c_r[copy] <= c_tw;
      s_r[copy] <= s_tw;
      b_re_r[copy] <= a_re_r;
      b_im_r[copy] <= a_im_r;
    end
  end

  // Step 3: four products, each as two partial products on the bytes of the
  // twiddle (low byte unsigned, high byte signed). The step sums join them,
  // which keeps the twiddle register's fan-out off a full 16 x 16 multiply.
  localparam int BYTE_W = 8;
  localparam int PART_W = DATA_W + BYTE_W + 1;

  typedef logic signed [PART_W-1:0] part_t;

  function automatic part_t low_part(input logic signed [DATA_W-1:0] a, input logic [BYTE_W-1:0] b);
    part_t product;
    product = a * $signed({1'b0, b});
    return product;
  endfunction

  function automatic part_t high_part(input logic signed [DATA_W-1:0] a,
                                      input logic signed [BYTE_W-1:0] b);
    part_t product;
    product = a * b;
    return product;
  endfunction

  function automatic logic signed [ACC_W-1:0] join_parts(input part_t low, input part_t high);
    return ACC_W'(low) + (ACC_W'(high) <<< BYTE_W);
  endfunction

  part_t re_c_low_r;
  part_t re_c_high_r;
  part_t im_s_low_r;
  part_t im_s_high_r;
  part_t im_c_low_r;
  part_t im_c_high_r;
  part_t re_s_low_r;
  part_t re_s_high_r;

  always_ff @(posedge i_clk) begin
    re_c_low_r  <= low_part(b_re_r[0], c_r[0][BYTE_W-1:0]);
    re_c_high_r <= high_part(b_re_r[0], c_r[0][TW_W-1:BYTE_W]);
    im_s_low_r  <= low_part(b_im_r[0], s_r[0][BYTE_W-1:0]);
    im_s_high_r <= high_part(b_im_r[0], s_r[0][TW_W-1:BYTE_W]);
    im_c_low_r  <= low_part(b_im_r[1], c_r[1][BYTE_W-1:0]);
    im_c_high_r <= high_part(b_im_r[1], c_r[1][TW_W-1:BYTE_W]);
    re_s_low_r  <= low_part(b_re_r[1], s_r[1][BYTE_W-1:0]);
    re_s_high_r <= high_part(b_re_r[1], s_r[1][TW_W-1:BYTE_W]);
  end

  logic signed [ACC_W-1:0] re_c;
  logic signed [ACC_W-1:0] im_s;
  logic signed [ACC_W-1:0] im_c;
  logic signed [ACC_W-1:0] re_s;

  assign re_c = join_parts(re_c_low_r, re_c_high_r);
  assign im_s = join_parts(im_s_low_r, im_s_high_r);
  assign im_c = join_parts(im_c_low_r, im_c_high_r);
  assign re_s = join_parts(re_s_low_r, re_s_high_r);

  // Step 4: sums, rounding half up, wrap (the fraction bits only round)
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ACC_W-FRAC-1:0] res_re;
  logic signed [ACC_W-FRAC-1:0] res_im;

  if (INVERSE) begin : g_conj
    assign acc_re = re_c - im_s + HALF;
    assign acc_im = im_c + re_s + HALF;
  end else begin : g_fwd
    assign acc_re = re_c + im_s + HALF;
    assign acc_im = im_c - re_s + HALF;
  end

  assign res_re = acc_re[ACC_W-1:FRAC];
  assign res_im = acc_im[ACC_W-1:FRAC];

  logic signed [DATA_W-1:0] re_r;
  logic signed [DATA_W-1:0] im_r;

  always_ff @(posedge i_clk) begin
    re_r <= res_re[DATA_W-1:0];
    im_r <= res_im[DATA_W-1:0];
  end

  function automatic logic fits(input logic signed [ACC_W-FRAC-1:0] v);
    return v[ACC_W-FRAC-1:DATA_W-1] == {(ACC_W - FRAC - DATA_W + 1) {v[DATA_W-1]}};
  endfunction

  assign o_valid = valid_r[3];
  assign o_re = re_r;
  assign o_im = im_r;
  assign o_ovf = valid_r[2] && !(fits(res_re) && fits(res_im));

  // Parameter checks
  if ((PASS < 0) || (PASS > 3)) begin : g_bad_pass
    $error("jsh_fft_twiddle has passes 0 to 3");
  end

endmodule
