// Word pipeline of the slot NCO bank
//
// One request enters per cycle with the slot table values it needs and leaves
// seven cycles later with its carrier and code words. The Doppler times ratio
// product is built from eight 16 x 8 pieces over five stages. This is the only
// wide multiplier of the bank, and every request shares it.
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
  localparam int BYTE_W = 8;
  localparam int PIECE_W = HALF_W + BYTE_W;
  localparam int PART_W = 2 * HALF_W;
  localparam int MID_W = PART_W + 1;
  localparam int LOW_W = PART_W + HALF_W + 1;
  localparam int STAGES = 7;

  // Fields that ride along unchanged
  typedef struct packed {
    word_src_e src;
    ch_t ch;
    gen_t gen;
    logic [FREQ_W-1:0] doppler;
    block_t apply_block;
    logic stop;
  } pass_t;

  typedef logic [PIECE_W-1:0] piece_t;
  typedef logic [PART_W-1:0] part_t;

  logic [STAGES-1:0] valid_r;
  pass_t pass_r[STAGES];

  // Stage 0
  logic [FREQ_W-1:0] s0_base_r;
  logic [FREQ_W-1:0] s0_spacing_r;
  logic signed [SLOT_NUM_W:0] s0_slot_num_r;
  logic [FREQ_W-1:0] s0_chip_rate_r;
  logic [FREQ_W-1:0] s0_code_corr_r;
  logic [RATIO_W-1:0] s0_ratio_r;
  logic [FREQ_W-1:0] s0_mul_doppler_r[2];
  logic [RATIO_W-1:0] s0_mul_ratio_r[2];

  // Stage 1
  piece_t s1_piece_r[2][2][2];
  logic [FREQ_W-1:0] s1_slot_term_r;
  logic [FREQ_W-1:0] s1_carr_sum_r;
  logic [FREQ_W-1:0] s1_code_sum_r;
  logic [RATIO_W-1:0] s1_ratio_r;
  logic signed [FREQ_W-1:0] slot_num_ext;

  // Stage 2
  part_t s2_part_r[2][2];
  logic [RATIO_W-1:0] s2_fix_r;
  logic [FREQ_W-1:0] s2_carr_word_r;
  logic [FREQ_W-1:0] s2_code_sum_r;

  // Stage 3
  part_t s3_low_low_r;
  logic [MID_W-1:0] s3_mid_r;
  logic [FREQ_W-1:0] s3_high_r;
  logic [FREQ_W-1:0] s3_carr_word_r;
  logic [FREQ_W-1:0] s3_code_sum_r;

  // Stage 4
  // The low half of this sum only carries into the bits that are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOW_W-1:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HALF_W:0] s4_low_upper_r;
  logic [FREQ_W-1:0] s4_high_r;
  logic [FREQ_W-1:0] s4_carr_word_r;
  logic [FREQ_W-1:0] s4_code_sum_r;

  // Stage 5
  // Bits below RATIO_SHIFT are dropped by the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FREQ_W-1:0] upper;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FREQ_W-1:0] s5_aiding_r;
  logic [FREQ_W-1:0] s5_carr_word_r;
  logic [FREQ_W-1:0] s5_code_sum_r;

  // Stage 6
  logic [FREQ_W-1:0] s6_carr_word_r;
  logic [FREQ_W-1:0] s6_code_word_r;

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
  // The multiplier takes its own copies of D and the ratio, one per half of
  // the other operand, so each bit drives about 16 gates instead of 32.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_base_r <= i_base;
      s0_spacing_r <= i_spacing;
      s0_slot_num_r <= i_slot_num;
      s0_chip_rate_r <= i_chip_rate;
      s0_code_corr_r <= i_code_corr;
      s0_ratio_r <= i_ratio;
      for (int half = 0; half < 2; half++) begin
        s0_mul_doppler_r[half] <= i_doppler;
        s0_mul_ratio_r[half]   <= i_ratio;
      end
    end
  end

  // Stage 1: sixteen by eight bit pieces, slot term, first sums
  // D is taken as unsigned here. Stage 2 takes 2^32 x ratio off again for a
  // negative D, which gives the same product bits [63:32].
  assign slot_num_ext = FREQ_W'(s0_slot_num_r);

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int d_half = 0; d_half < 2; d_half++) begin
        for (int r_half = 0; r_half < 2; r_half++) begin
          for (int part = 0; part < 2; part++) begin
            s1_piece_r[d_half][r_half][part] <=
                s0_mul_doppler_r[r_half][d_half*HALF_W+:HALF_W] *
                s0_mul_ratio_r[d_half][r_half*HALF_W+part*BYTE_W+:BYTE_W];
          end
        end
      end
      s1_ratio_r <= s0_ratio_r;
      s1_slot_term_r <= slot_num_ext * $signed(s0_spacing_r);
      s1_carr_sum_r <= s0_base_r + pass_r[0].doppler;
      s1_code_sum_r <= s0_chip_rate_r + s0_code_corr_r;
    end
  end

  // Stage 2: carrier word, 16 x 16 partial products, sign correction
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      for (int d_half = 0; d_half < 2; d_half++) begin
        for (int r_half = 0; r_half < 2; r_half++) begin
          s2_part_r[d_half][r_half] <= PART_W'(s1_piece_r[d_half][r_half][0]) +
              {s1_piece_r[d_half][r_half][1], BYTE_W'(0)};
        end
      end
      s2_fix_r <= pass_r[1].doppler[FREQ_W-1] ? s1_ratio_r : '0;
      s2_carr_word_r <= s1_carr_sum_r + s1_slot_term_r;
      s2_code_sum_r <= s1_code_sum_r;
    end
  end

  // Stage 3: middle sum, corrected high product
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      s3_low_low_r <= s2_part_r[0][0];
      s3_mid_r <= MID_W'(s2_part_r[0][1]) + MID_W'(s2_part_r[1][0]);
      s3_high_r <= s2_part_r[1][1] - s2_fix_r;
      s3_carr_word_r <= s2_carr_word_r;
      s3_code_sum_r <= s2_code_sum_r;
    end
  end

  // Stage 4: carry of the low product into bit 32
  assign low_sum = LOW_W'(s3_low_low_r) + {s3_mid_r, HALF_W'(0)};

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      s4_low_upper_r <= low_sum[LOW_W-1:PART_W];
      s4_high_r <= s3_high_r;
      s4_carr_word_r <= s3_carr_word_r;
      s4_code_sum_r <= s3_code_sum_r;
    end
  end

  // Stage 5: bits [63:32] of the product, [63:40] kept
  assign upper = s4_high_r + FREQ_W'(s4_low_upper_r);

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      s5_aiding_r <= FREQ_W'($signed(upper[FREQ_W-1:RATIO_SHIFT-FREQ_W]));
      s5_carr_word_r <= s4_carr_word_r;
      s5_code_sum_r <= s4_code_sum_r;
    end
  end

  // Stage 6: code word
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      s6_carr_word_r <= s5_carr_word_r;
      s6_code_word_r <= s5_code_sum_r + s5_aiding_r;
    end
  end

  assign o_valid = valid_r[STAGES-1];

  always_comb begin
    o_rsp.src = pass_r[STAGES-1].src;
    o_rsp.ch = pass_r[STAGES-1].ch;
    o_rsp.gen = pass_r[STAGES-1].gen;
    o_rsp.words.carr_word = s6_carr_word_r;
    o_rsp.words.code_word = s6_code_word_r;
    o_rsp.doppler = pass_r[STAGES-1].doppler;
    o_rsp.apply_block = pass_r[STAGES-1].apply_block;
    o_rsp.stop = pass_r[STAGES-1].stop;
  end

endmodule
