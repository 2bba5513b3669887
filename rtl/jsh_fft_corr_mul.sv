// Spectrum multiply of the FFT correlator. The code frame's spectrum is
// written to the code RAM at its natural index. Every block spectrum sample X[k]
// is multiplied by the conjugate of the code spectrum at (k - shift) mod 1,024
// and then by the half-sample phase H[k], and both products leave together for
// the two inverse FFTs six cycles after the sample entered. A bin whose power
// exceeds the block's excision limit, or half of it in this block and the one
// before in the row, leaves as zero in both products, so a strong tone drops
// out of the search.
module jsh_fft_corr_mul
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  cplx_t                     i_sample,
    input  logic       [FFT_LOG2-1:0] i_index,
    input  logic                      i_last,
    input  frame_tag_t                i_tag,
    input  logic       [ LIMIT_W-1:0] i_limit,
    output logic                      o_valid,
    output cplx_t                     o_product,
    output cplx_t                     o_phased,
    output logic                      o_last,
    output frame_tag_t                o_tag,
    output logic                      o_idle
);

  localparam int SUM_W = 2 * FFT_DATA_W + 1;
  localparam int BYTE_W = 8;
  localparam int PART_W = FFT_DATA_W + BYTE_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PART_W-1:0] part_t;

  // Partial products of a 16 x 16 multiply, split on the second operand's
  // bytes: the low byte unsigned and the high byte signed
  typedef struct packed {
    part_t low;
    part_t high;
  } parts_t;

  function automatic parts_t split_product(logic signed [FFT_DATA_W-1:0] a,
                                           logic signed [FFT_DATA_W-1:0] b);
    parts_t parts;
    parts.low  = a * $signed({1'b0, b[BYTE_W-1:0]});
    parts.high = a * $signed(b[FFT_DATA_W-1:BYTE_W]);
    return parts;
  endfunction

  function automatic sum_t join_product(parts_t parts);
    return sum_t'(parts.low) + (sum_t'(parts.high) <<< BYTE_W);
  endfunction

  function automatic sum_t round_shift(sum_t value, int shift);
    return (value + (sum_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic signed [FFT_DATA_W-1:0] saturate(sum_t value);
    if (value > sum_t'(2 ** (FFT_DATA_W - 1) - 1)) begin
      return FFT_DATA_W'(2 ** (FFT_DATA_W - 1) - 1);
    end else if (value < -sum_t'(2 ** (FFT_DATA_W - 1))) begin
      return FFT_DATA_W'(-(2 ** (FFT_DATA_W - 1)));
    end
    return FFT_DATA_W'(value);
  endfunction

  // Valid bits of stages 1 to 6; stage 2 on carries block samples only
  logic block_read;
  logic valid1_r;
  logic valid2_r;
  logic valid3_r;
  logic valid4_r;
  logic valid5_r;
  logic valid6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      {valid6_r, valid5_r, valid4_r, valid3_r, valid2_r, valid1_r} <= '0;
    end else begin
      {valid6_r, valid5_r, valid4_r, valid3_r, valid2_r, valid1_r} <= {
        valid5_r, valid4_r, valid3_r, valid2_r, block_read, i_valid
      };
    end
  end

  // Code RAM and phase table, read straight from the FFT output registers so
  // that their words can be registered before the products
  logic                         code_write;
  logic                         block_fetch;
  logic        [  FFT_LOG2-1:0] shift;
  logic        [  FFT_LOG2-1:0] code_addr;
  cplx_t                        code;
  logic signed [FFT_DATA_W-1:0] phase_cos;
  logic signed [FFT_DATA_W-1:0] phase_sin;

  assign code_write = i_valid && i_tag.code;
  assign block_fetch = i_valid && !i_tag.code;
  assign shift = FFT_LOG2'(i_tag.doppler >>> 1);
  assign code_addr = i_index - shift;

  jsh_ram_1r1w #(
      .DEPTH(FFT_N),
      .WIDTH($bits(cplx_t))
  ) u_code_ram (
      .i_clk  (i_clk),
      .i_we   (code_write),
      .i_waddr(i_index),
      .i_wdata(i_sample),
      .i_re   (block_fetch),
      .i_raddr(code_addr),
      .o_rdata(code)
  );

  // Loud bins of the previous block, read with the code word and written at stage 4
  logic                loud_before;
  logic                loud_write;
  logic [FFT_LOG2-1:0] loud_addr;
  logic                loud_now;

  jsh_ram_1r1w #(
      .DEPTH(FFT_N),
      .WIDTH(1)
  ) u_loud_ram (
      .i_clk  (i_clk),
      .i_we   (loud_write),
      .i_waddr(loud_addr),
      .i_wdata(loud_now),
      .i_re   (block_fetch),
      .i_raddr(i_index),
      .o_rdata(loud_before)
  );

  jsh_fft_corr_phase_rom u_phase (
      .i_clk  (i_clk),
      .i_en   (block_fetch),
      .i_index(i_index),
      .o_cos  (phase_cos),
      .o_sin  (phase_sin)
  );

  // Stage 1: input register
  logic                      last1_r;
  cplx_t                     x1_r;
  frame_tag_t                tag1_r;
  logic       [ LIMIT_W-1:0] limit1_r;
  logic       [FFT_LOG2-1:0] index1_r;
  logic                      prior1;

  assign block_read = valid1_r && !tag1_r.code;
  assign prior1 = loud_before && !tag1_r.first;

  always_ff @(posedge i_clk) begin
    x1_r <= i_sample;
    last1_r <= i_last;
    tag1_r <= i_tag;
    limit1_r <= i_limit;
    index1_r <= i_index;
  end

  // Stage 2: code and phase words registered. Each product takes its own copy
  // of both operands, and keep stops synthesis from joining the copies, because
  // one register feeding two multipliers was the worst path of the correlator.
  localparam int RE_RE = 0;
  localparam int IM_IM = 1;
  localparam int IM_RE = 2;
  localparam int RE_IM = 3;

  logic last2_r;
  (* keep *) logic signed [FFT_DATA_W-1:0] x_op2_r[4];
  (* keep *) logic signed [FFT_DATA_W-1:0] code_op2_r[4];
  (* keep *) logic signed [FFT_DATA_W-1:0] square_op2_r[2];
  logic signed [FFT_DATA_W-1:0] cos2_r;
  logic signed [FFT_DATA_W-1:0] sin2_r;
  logic [LIMIT_W-1:0] limit2_r;
  logic [FFT_LOG2-1:0] index2_r;
  logic prior2_r;
  frame_tag_t tag2_r;

  always_ff @(posedge i_clk) begin
    square_op2_r[0] <= x1_r.re;
    square_op2_r[1] <= x1_r.im;
    limit2_r <= limit1_r;
    index2_r <= index1_r;
    prior2_r <= prior1;
    x_op2_r[RE_RE] <= x1_r.re;
    x_op2_r[IM_IM] <= x1_r.im;
    x_op2_r[IM_RE] <= x1_r.im;
    x_op2_r[RE_IM] <= x1_r.re;
    code_op2_r[RE_RE] <= code.re;
    code_op2_r[IM_IM] <= code.im;
    code_op2_r[IM_RE] <= code.re;
    code_op2_r[RE_IM] <= code.im;
    cos2_r <= phase_cos;
    sin2_r <= phase_sin;
    last2_r <= last1_r;
    tag2_r <= tag1_r;
  end

  // Stage 3: code products as byte partial products
  logic last3_r;
  parts_t re_re3_r;
  parts_t im_im3_r;
  parts_t im_re3_r;
  parts_t re_im3_r;
  parts_t re_square3_r;
  parts_t im_square3_r;
  logic [LIMIT_W-1:0] limit3_r;
  logic [FFT_LOG2-1:0] index3_r;
  logic prior3_r;
  logic signed [FFT_DATA_W-1:0] cos3_r;
  logic signed [FFT_DATA_W-1:0] sin3_r;
  frame_tag_t tag3_r;

  always_ff @(posedge i_clk) begin
    re_square3_r <= split_product(square_op2_r[0], square_op2_r[0]);
    im_square3_r <= split_product(square_op2_r[1], square_op2_r[1]);
    limit3_r <= limit2_r;
    index3_r <= index2_r;
    prior3_r <= prior2_r;
    re_re3_r <= split_product(x_op2_r[RE_RE], code_op2_r[RE_RE]);
    im_im3_r <= split_product(x_op2_r[IM_IM], code_op2_r[IM_IM]);
    im_re3_r <= split_product(x_op2_r[IM_RE], code_op2_r[IM_RE]);
    re_im3_r <= split_product(x_op2_r[RE_IM], code_op2_r[RE_IM]);
    cos3_r   <= cos2_r;
    sin3_r   <= sin2_r;
    last3_r  <= last2_r;
    tag3_r   <= tag2_r;
  end

  // Stage 4: product sums rounded, and the bin power
  localparam int COS_USE = 0;
  localparam int SIN_USE = 1;

  logic signed [FFT_DATA_W-1:0] product_re;
  logic signed [FFT_DATA_W-1:0] product_im;
  logic last4_r;
  logic [BIN_POWER_W-1:0] power4_r;
  logic [LIMIT_W-1:0] limit4_r;
  logic [FFT_LOG2-1:0] index4_r;
  logic prior4_r;
  (* keep *) logic signed [FFT_DATA_W-1:0] re4_r[2];
  (* keep *) logic signed [FFT_DATA_W-1:0] im4_r[2];
  (* keep *) logic signed [FFT_DATA_W-1:0] cos4_r[2];
  (* keep *) logic signed [FFT_DATA_W-1:0] sin4_r[2];
  frame_tag_t tag4_r;

  // Products of excised bins may not fit 16 bits; they are dropped at stage 6
  assign product_re = FFT_DATA_W'(round_shift(join_product(re_re3_r) + join_product(im_im3_r), PRODUCT_SHIFT));
  assign product_im = FFT_DATA_W'(round_shift(join_product(im_re3_r) - join_product(re_im3_r), PRODUCT_SHIFT));

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < 2; copy++) begin
      re4_r[copy]  <= product_re;
      im4_r[copy]  <= product_im;
      cos4_r[copy] <= cos3_r;
      sin4_r[copy] <= sin3_r;
    end
    power4_r <= BIN_POWER_W'(join_product(re_square3_r) + join_product(im_square3_r));
    limit4_r <= limit3_r;
    index4_r <= index3_r;
    prior4_r <= prior3_r;
    last4_r  <= last3_r;
    tag4_r   <= tag3_r;
  end

  // Stage 5: phase products, split like the code products, and the excision test
  logic over;

  assign over = power4_r > BIN_POWER_W'(limit4_r);
  assign loud_now = power4_r > BIN_POWER_W'(limit4_r >> 1);
  assign loud_write = valid4_r;
  assign loud_addr = index4_r;

  logic last5_r;
  logic keep5_r;
  cplx_t product5_r;
  parts_t re_cos5_r;
  parts_t im_sin5_r;
  parts_t re_sin5_r;
  parts_t im_cos5_r;
  frame_tag_t tag5_r;

  always_ff @(posedge i_clk) begin
    re_cos5_r <= split_product(re4_r[COS_USE], cos4_r[0]);
    im_sin5_r <= split_product(im4_r[SIN_USE], sin4_r[0]);
    re_sin5_r <= split_product(re4_r[SIN_USE], sin4_r[1]);
    im_cos5_r <= split_product(im4_r[COS_USE], cos4_r[1]);
    product5_r.re <= re4_r[COS_USE];
    product5_r.im <= im4_r[COS_USE];
    keep5_r <= !over && !(loud_now && prior4_r);
    last5_r <= last4_r;
    tag5_r <= tag4_r;
  end

  // Stage 6: phased sums rounded and saturated, and excised bins zeroed
  logic last6_r;
  cplx_t product6_r;
  cplx_t phased6_r;
  frame_tag_t tag6_r;

  always_ff @(posedge i_clk) begin
    phased6_r.re <= keep5_r ? saturate(
        round_shift(join_product(re_cos5_r) - join_product(im_sin5_r), PHASE_SHIFT)
    ) : '0;
    phased6_r.im <= keep5_r ? saturate(
        round_shift(join_product(re_sin5_r) + join_product(im_cos5_r), PHASE_SHIFT)
    ) : '0;
    product6_r <= keep5_r ? product5_r : '0;
    last6_r <= last5_r;
    tag6_r <= tag5_r;
  end

  assign o_valid = valid6_r;
  assign o_product = product6_r;
  assign o_phased = phased6_r;
  assign o_last = last6_r;
  assign o_tag = tag6_r;
  assign o_idle = !(valid1_r || valid2_r || valid3_r || valid4_r || valid5_r || valid6_r);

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

  // Blocks read the code RAM only once a whole code frame has been written
  logic code_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_written_r <= 1'b0;
    end else if (code_write && i_last) begin
      code_written_r <= 1'b1;
    end
  end

  a_code_before_blocks :
  assert property (@(posedge i_clk) disable iff (!reset_done) block_fetch |-> code_written_r);
  a_input_known :
  assert property (@(posedge i_clk) disable iff (!reset_done) !$isunknown(i_valid));

  // Every kept product lies within the bound of the chapter
  localparam logic signed [FFT_DATA_W-1:0] BOUND = FFT_DATA_W'(PRODUCT_BOUND);

  a_product_in_range :
  assert property (@(posedge i_clk) disable iff (!reset_done) valid6_r |->
      (product6_r.re <= BOUND) && (product6_r.re >= -BOUND) &&
      (product6_r.im <= BOUND) && (product6_r.im >= -BOUND));
`endif

endmodule
