// Word pipeline of the slot NCO bank
//
// One request enters per cycle with the slot table values it needs and leaves
// six cycles later with its carrier and code words. The Doppler times ratio
// product is built from four 16 x 16 partial products over three stages, so this
// is the only wide multiplier of the bank and every request shares it.
module jsh_nco_words
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input word_src_e                  i_src,
    input ch_t                        i_ch,
    input gen_t                       i_gen,
    input logic        [  FREQ_W-1:0] i_doppler,
    input logic        [  FREQ_W-1:0] i_code_corr,
    input block_t                     i_apply_block,
    input logic                       i_stop,
    input logic        [  FREQ_W-1:0] i_base,
    input logic        [  FREQ_W-1:0] i_spacing,
    input logic signed [SLOT_NUM_W:0] i_slot_num,
    input logic        [  FREQ_W-1:0] i_chip_rate,
    input logic        [ RATIO_W-1:0] i_ratio,

    output logic      o_valid,
    output word_rsp_t o_rsp
);

  localparam int HALF_W = 16;
  localparam int PART_W = 2 * HALF_W + 1;
  localparam int MID_W = PART_W + 1;
  localparam int PRODUCT_W = FREQ_W + RATIO_W;
  localparam int AIDING_W = PRODUCT_W - RATIO_SHIFT;
  localparam int STAGES = 6;

  // Fields that ride along unchanged
  typedef struct packed {
    word_src_e src;
    ch_t ch;
    gen_t gen;
    logic [FREQ_W-1:0] doppler;
    block_t apply_block;
    logic stop;
  } pass_t;

  typedef logic signed [PART_W-1:0] part_t;

  logic [STAGES-1:0] valid_r;
  pass_t pass_r[STAGES];

  // Stage 0
  logic [FREQ_W-1:0] s0_base_r;
  logic [FREQ_W-1:0] s0_spacing_r;
  logic signed [SLOT_NUM_W:0] s0_slot_num_r;
  logic [FREQ_W-1:0] s0_chip_rate_r;
  logic [FREQ_W-1:0] s0_code_corr_r;
  logic [RATIO_W-1:0] s0_ratio_r;

  // Stage 1
  part_t s1_low_low_r;
  part_t s1_low_high_r;
  part_t s1_high_low_r;
  logic [FREQ_W-1:0] s1_high_high_r;
  logic [HALF_W-1:0] s1_ratio_high_r;
  logic [FREQ_W-1:0] s1_slot_term_r;
  logic [FREQ_W-1:0] s1_carr_sum_r;
  logic [FREQ_W-1:0] s1_code_sum_r;
  logic signed [FREQ_W-1:0] slot_num_ext;
  logic signed [HALF_W:0] doppler_low;
  logic signed [HALF_W-1:0] doppler_high;
  logic [HALF_W-1:0] doppler_high_bits;
  logic signed [HALF_W:0] ratio_low;
  logic signed [HALF_W:0] ratio_high;
  logic [HALF_W-1:0] ratio_high_bits;

  // Stage 2
  part_t s2_low_low_r;
  logic signed [MID_W-1:0] s2_mid_r;
  logic [FREQ_W-1:0] s2_high_high_r;
  logic [HALF_W-1:0] high_fix;
  logic [FREQ_W-1:0] s2_carr_word_r;
  logic [FREQ_W-1:0] s2_code_sum_r;

  // Stage 3
  // The low words of these sums only carry into the bits that are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PRODUCT_W-1:0] partial;
  logic [FREQ_W-1:0] upper;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FREQ_W-1:0] s3_partial_upper_r;
  logic [FREQ_W-1:0] s3_high_high_r;
  logic [FREQ_W-1:0] s3_carr_word_r;
  logic [FREQ_W-1:0] s3_code_sum_r;

  // Stage 4
  logic signed [AIDING_W-1:0] s4_aiding_r;
  logic [FREQ_W-1:0] s4_carr_word_r;
  logic [FREQ_W-1:0] s4_code_sum_r;

  // Stage 5
  logic [FREQ_W-1:0] s5_carr_word_r;
  logic [FREQ_W-1:0] s5_code_word_r;

  // Valid and pass-through
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pass_r[0].src <= i_src;
      pass_r[0].ch <= i_ch;
      pass_r[0].gen <= i_gen;
      pass_r[0].doppler <= i_doppler;
      pass_r[0].apply_block <= i_apply_block;
      pass_r[0].stop <= i_stop;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        pass_r[stage] <= pass_r[stage-1];
      end
    end
  end

  // Stage 0: operands
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_base_r <= i_base;
      s0_spacing_r <= i_spacing;
      s0_slot_num_r <= i_slot_num;
      s0_chip_rate_r <= i_chip_rate;
      s0_code_corr_r <= i_code_corr;
      s0_ratio_r <= i_ratio;
    end
  end

  // Stage 1: partial products, slot term, first sums
  assign slot_num_ext = FREQ_W'(s0_slot_num_r);
  assign doppler_low = {1'b0, pass_r[0].doppler[HALF_W-1:0]};
  assign doppler_high = pass_r[0].doppler[FREQ_W-1:HALF_W];
  assign doppler_high_bits = pass_r[0].doppler[FREQ_W-1:HALF_W];
  assign ratio_low = {1'b0, s0_ratio_r[HALF_W-1:0]};
  assign ratio_high = {1'b0, s0_ratio_r[RATIO_W-1:HALF_W]};
  assign ratio_high_bits = s0_ratio_r[RATIO_W-1:HALF_W];

  // The high Doppler half is multiplied as unsigned, because its sign bit would
  // otherwise fan out over every row of the signed product. Stage 2 takes
  // 2^16 x ratio_high off again for a negative Doppler, which gives the same
  // low 32 bits.

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      s1_low_low_r <= doppler_low * ratio_low;
      s1_low_high_r <= doppler_low * ratio_high;
      s1_high_low_r <= doppler_high * ratio_low;
      s1_high_high_r <= FREQ_W'(doppler_high_bits * ratio_high_bits);
      s1_ratio_high_r <= ratio_high_bits;
      s1_slot_term_r <= slot_num_ext * $signed(s0_spacing_r);
      s1_carr_sum_r <= s0_base_r + pass_r[0].doppler;
      s1_code_sum_r <= s0_chip_rate_r + s0_code_corr_r;
    end
  end

  // Stage 2: carrier word, middle partial products, sign of the high product
  assign high_fix = pass_r[1].doppler[FREQ_W-1] ? s1_ratio_high_r : '0;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      s2_low_low_r <= s1_low_low_r;
      s2_mid_r <= MID_W'(s1_low_high_r) + MID_W'(s1_high_low_r);
      s2_high_high_r <= s1_high_high_r - {high_fix, HALF_W'(0)};
      s2_carr_word_r <= s1_carr_sum_r + s1_slot_term_r;
      s2_code_sum_r <= s1_code_sum_r;
    end
  end

  // Stage 3: low 64 bits of the low and middle products
  assign partial = PRODUCT_W'(s2_low_low_r) + (PRODUCT_W'(s2_mid_r) <<< HALF_W);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      s3_partial_upper_r <= partial[PRODUCT_W-1:FREQ_W];
      s3_high_high_r <= s2_high_high_r;
      s3_carr_word_r <= s2_carr_word_r;
      s3_code_sum_r <= s2_code_sum_r;
    end
  end

  // Stage 4: upper half of the product
  assign upper = s3_partial_upper_r + s3_high_high_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      s4_aiding_r <= upper[FREQ_W-1:RATIO_SHIFT-FREQ_W];
      s4_carr_word_r <= s3_carr_word_r;
      s4_code_sum_r <= s3_code_sum_r;
    end
  end

  // Stage 5: code word
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      s5_carr_word_r <= s4_carr_word_r;
      s5_code_word_r <= s4_code_sum_r + FREQ_W'(s4_aiding_r);
    end
  end

  assign o_valid = valid_r[STAGES-1];

  always_comb begin
    o_rsp.src = pass_r[STAGES-1].src;
    o_rsp.ch = pass_r[STAGES-1].ch;
    o_rsp.gen = pass_r[STAGES-1].gen;
    o_rsp.words.carr_word = s5_carr_word_r;
    o_rsp.words.code_word = s5_code_word_r;
    o_rsp.doppler = pass_r[STAGES-1].doppler;
    o_rsp.apply_block = pass_r[STAGES-1].apply_block;
    o_rsp.stop = pass_r[STAGES-1].stop;
  end

endmodule
