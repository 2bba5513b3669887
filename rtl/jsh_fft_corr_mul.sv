// Spectrum multiply of the FFT correlator. The code frame's spectrum is
// written to the code RAM at its natural index. Every block spectrum sample X[k]
// is multiplied by the conjugate of the code spectrum at (k - shift) mod 1,024
// and then by the half-sample phase H[k], and both products leave together for
// the two inverse FFTs six cycles after the sample entered.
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
    output logic                      o_valid,
    output cplx_t                     o_product,
    output cplx_t                     o_phased,
    output logic                      o_last,
    output frame_tag_t                o_tag,
    output logic                      o_idle
);

  localparam int SUM_W = 2 * FFT_DATA_W + 1;
  localparam int PRODUCT_FULL_W = 2 * FFT_DATA_W;

  typedef logic signed [PRODUCT_FULL_W-1:0] full_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic signed [FFT_DATA_W-1:0] round_clamp(sum_t value, int shift, int width);
    sum_t rounded;
    sum_t high;
    sum_t low;
    rounded = (value + (sum_t'(1) <<< (shift - 1))) >>> shift;
    high = (sum_t'(1) <<< (width - 1)) - 1;
    low = -(sum_t'(1) <<< (width - 1));
    if (rounded > high) begin
      return FFT_DATA_W'(high);
    end else if (rounded < low) begin
      return FFT_DATA_W'(low);
    end
    return FFT_DATA_W'(rounded);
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

  // Stage 1: input register
  logic                      last1_r;
  cplx_t                     x1_r;
  logic       [FFT_LOG2-1:0] index1_r;
  frame_tag_t                tag1_r;

  always_ff @(posedge i_clk) begin
    x1_r <= i_sample;
    index1_r <= i_index;
    last1_r <= i_last;
    tag1_r <= i_tag;
  end

  // Code RAM and phase table
  logic                         code_write;
  logic        [  FFT_LOG2-1:0] shift;
  logic        [  FFT_LOG2-1:0] code_addr;
  cplx_t                        code;
  logic signed [FFT_DATA_W-1:0] phase_cos;
  logic signed [FFT_DATA_W-1:0] phase_sin;

  assign code_write = valid1_r && tag1_r.code;
  assign block_read = valid1_r && !tag1_r.code;
  assign shift = FFT_LOG2'(tag1_r.doppler >>> 1);
  assign code_addr = index1_r - shift;

  jsh_ram_1r1w #(
      .DEPTH(FFT_N),
      .WIDTH($bits(cplx_t))
  ) u_code_ram (
      .i_clk  (i_clk),
      .i_we   (code_write),
      .i_waddr(index1_r),
      .i_wdata(x1_r),
      .i_re   (block_read),
      .i_raddr(code_addr),
      .o_rdata(code)
  );

  jsh_fft_corr_phase_rom u_phase (
      .i_clk  (i_clk),
      .i_en   (block_read),
      .i_index(index1_r),
      .o_cos  (phase_cos),
      .o_sin  (phase_sin)
  );

  // Stage 2: code products
  logic       last2_r;
  cplx_t      x2_r;
  frame_tag_t tag2_r;

  always_ff @(posedge i_clk) begin
    x2_r <= x1_r;
    last2_r <= last1_r;
    tag2_r <= tag1_r;
  end

  logic last3_r;
  full_t re_re3_r;
  full_t im_im3_r;
  full_t im_re3_r;
  full_t re_im3_r;
  logic signed [FFT_DATA_W-1:0] cos3_r;
  logic signed [FFT_DATA_W-1:0] sin3_r;
  frame_tag_t tag3_r;

  always_ff @(posedge i_clk) begin
    re_re3_r <= x2_r.re * code.re;
    im_im3_r <= x2_r.im * code.im;
    im_re3_r <= x2_r.im * code.re;
    re_im3_r <= x2_r.re * code.im;
    cos3_r   <= phase_cos;
    sin3_r   <= phase_sin;
    last3_r  <= last2_r;
    tag3_r   <= tag2_r;
  end

  // Stage 3: product sums, rounded and clamped to 15 bits
  logic last4_r;
  cplx_t product4_r;
  logic signed [FFT_DATA_W-1:0] cos4_r;
  logic signed [FFT_DATA_W-1:0] sin4_r;
  frame_tag_t tag4_r;

  always_ff @(posedge i_clk) begin
    product4_r.re <= round_clamp(sum_t'(re_re3_r) + sum_t'(im_im3_r), PRODUCT_SHIFT, PRODUCT_W);
    product4_r.im <= round_clamp(sum_t'(im_re3_r) - sum_t'(re_im3_r), PRODUCT_SHIFT, PRODUCT_W);
    cos4_r <= cos3_r;
    sin4_r <= sin3_r;
    last4_r <= last3_r;
    tag4_r <= tag3_r;
  end

  // Stage 4: phase products
  logic last5_r;
  cplx_t product5_r;
  full_t re_cos5_r;
  full_t im_sin5_r;
  full_t re_sin5_r;
  full_t im_cos5_r;
  frame_tag_t tag5_r;

  always_ff @(posedge i_clk) begin
    re_cos5_r <= product4_r.re * cos4_r;
    im_sin5_r <= product4_r.im * sin4_r;
    re_sin5_r <= product4_r.re * sin4_r;
    im_cos5_r <= product4_r.im * cos4_r;
    product5_r <= product4_r;
    last5_r <= last4_r;
    tag5_r <= tag4_r;
  end

  // Stage 5: phased sums, rounded and clamped to 16 bits
  logic last6_r;
  cplx_t product6_r;
  cplx_t phased6_r;
  frame_tag_t tag6_r;

  always_ff @(posedge i_clk) begin
    phased6_r.re <= round_clamp(sum_t'(re_cos5_r) - sum_t'(im_sin5_r), PHASE_SHIFT, FFT_DATA_W);
    phased6_r.im <= round_clamp(sum_t'(re_sin5_r) + sum_t'(im_cos5_r), PHASE_SHIFT, FFT_DATA_W);
    product6_r <= product5_r;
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
  // Blocks read the code RAM only once a whole code frame has been written
  logic code_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_written_r <= 1'b0;
    end else if (code_write && last1_r) begin
      code_written_r <= 1'b1;
    end
  end

  a_code_before_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_read |-> code_written_r);
  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_product_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid4_r |-> product4_r.re >= -(16'sd1 <<< (PRODUCT_W - 1)) && product4_r.re < (16'sd1 <<< (PRODUCT_W - 1)));
`endif

endmodule
