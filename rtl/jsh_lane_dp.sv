// Per-sample datapath of a correlator lane
//
// The NCO registers step once per issued sample and hold the state of the block
// that is running; they are loaded from the context at each block start. The
// carrier cycle count takes the carry of the fraction one sample late, so the
// exact state is the registers plus that pending step. The wiped and despread
// sample then flows through three more stages into the E, P, L, N and H
// accumulators, which take their seed from the context on the first sample of
// a block and report the dump and final values on the last stage. A sample
// that the pulse blanker flagged wipes to zero, and the samples and flagged
// samples of each half-epoch are counted beside the accumulators.
module jsh_lane_dp
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Block start
    input logic                               i_start,
    input nco_state_t                         i_start_nco,
    input nco_words_t                         i_start_words,
    input logic          [HALF_SPACING_W-1:0] i_start_half_spacing,
    input corr_acc_t                          i_start_acc,
    input blank_counts_t                      i_start_blank,

    // Sample issue
    input logic                      i_issue,
    input sample_t                   i_sample,
    input logic                      i_flag,
    input logic                      i_bad,
    input logic    [BLOCK_SHIFT-1:0] i_offset,
    input logic                      i_first,
    input logic                      i_last,
    input logic                      i_latch,
    input logic                      i_slot,

    // NCO state ahead of the issued sample
    output nco_state_t o_nco_cur,
    output logic       o_wrap,

    // Accumulator stage
    output logic                            o_end_valid,
    output logic                            o_end_bad,
    output logic          [BLOCK_SHIFT-1:0] o_end_offset,
    output logic                            o_end_first,
    output logic                            o_end_last,
    output logic                            o_end_latch,
    output logic                            o_end_slot,
    output logic                            o_end_dump,
    output logic          [    EPOCH_W-1:0] o_end_epoch,
    output corr_acc_t                       o_end_dump_acc,
    output blank_counts_t                   o_end_dump_blank,
    output corr_acc_t                       o_acc,
    output blank_counts_t                   o_blank
);

  localparam logic [CHIP_IDX_W-1:0] LAST_CHIP = CHIP_IDX_W'(CODE_LEN - 1);
  localparam logic [CHIP_IDX_W-1:0] MID_CHIP = CHIP_IDX_W'((CODE_LEN + 1) / 2);
  localparam int VALUE_W = CODE_W + 1;
  localparam int WIPE_W = 12;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Per-sample flags carried down the pipeline
  typedef struct packed {
    logic bad;
    logic [BLOCK_SHIFT-1:0] offset;
    logic first;
    logic last;
    logic latch;
    logic slot;
    logic wrap;
    logic half;
    logic first_half;
    logic flag;
    logic [EPOCH_W-1:0] epoch;
    logic early;
    logic prompt;
    logic late;
    logic noise;
  } tag_t;

  // NCO registers
  logic [PHASE_W-1:0] carr_cycles_r;
  logic [1:0] carr_step_r;
  logic [PHASE_W-1:0] carr_frac_r;
  logic [PHASE_W-1:0] code_frac_r;
  logic [CHIP_IDX_W-1:0] chip_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [LFSR_W-1:0] lfsr_p_r;
  logic [LFSR_W-1:0] lfsr_n_r;
  logic [FREQ_W-1:0] carr_word_r;
  logic [FREQ_W-1:0] code_word_r;
  logic [PHASE_W-1:0] half_r;

  logic [PHASE_W-1:0] carr_cycles;
  logic [PHASE_W-1:0] carr_cycles_up;
  logic [PHASE_W-1:0] carr_cycles_down;
  logic [PHASE_W:0] carr_frac_sum;
  logic [1:0] carr_step;
  logic [PHASE_W-1:0] code_frac_nxt;
  logic code_carry;
  logic [PHASE_W:0] early_sum;
  logic early_next;
  logic late_prev;
  logic step_wrap;
  logic step_half;
  logic [CHIP_IDX_W-1:0] chip_step;
  logic [EPOCH_W-1:0] epoch_step;
  logic [LFSR_W-1:0] lfsr_p_step;
  logic [LFSR_W-1:0] lfsr_n_step;

  // Pipeline registers
  logic s1_valid_r;
  tag_t s1_tag_r;
  sample_t s1_sample_r;
  logic [SINCOS_IDX_W-1:0] s1_index_r;

  logic s2_valid_r;
  tag_t s2_tag_r;
  value_t s2_vi_r;
  value_t s2_vq_r;
  logic signed [SINCOS_W-1:0] s2_cos_r;
  logic signed [SINCOS_W-1:0] s2_sin_r;
  logic signed [SINCOS_W-1:0] rom_cos;
  logic signed [SINCOS_W-1:0] rom_sin;

  logic s3_valid_r;
  tag_t s3_tag_r;
  wipe_t s3_wi_r;
  wipe_t s3_wq_r;
  logic signed [VALUE_W+SINCOS_W-1:0] prod_i_cos;
  logic signed [VALUE_W+SINCOS_W-1:0] prod_q_sin;
  logic signed [VALUE_W+SINCOS_W-1:0] prod_q_cos;
  logic signed [VALUE_W+SINCOS_W-1:0] prod_i_sin;
  wipe_t wipe_i;
  wipe_t wipe_q;

  // Accumulators
  corr_acc_t acc_r;
  corr_acc_t seed_r;
  corr_acc_t acc_base;
  corr_acc_t acc_sum;
  corr_acc_t acc_nxt;

  // Half-epoch counts
  blank_counts_t blank_r;
  blank_counts_t blank_seed_r;
  blank_counts_t blank_base;
  blank_counts_t blank_sum;
  blank_counts_t blank_nxt;

  // NCO step
  // The pending step is the carry out of the fraction less the sign of the
  // word, so it lies in -1 to +1. The count one up and one down is formed
  // from the register alone, and the step only selects.
  assign carr_cycles_up   = carr_cycles_r + 1'b1;
  assign carr_cycles_down = carr_cycles_r - 1'b1;

  always_comb begin
    unique case (carr_step_r)
      2'b01:   carr_cycles = carr_cycles_up;
      2'b11:   carr_cycles = carr_cycles_down;
      default: carr_cycles = carr_cycles_r;
    endcase
  end
  assign carr_frac_sum = {1'b0, carr_frac_r} + {1'b0, carr_word_r};
  assign carr_step = {1'b0, carr_frac_sum[PHASE_W]} - {1'b0, carr_word_r[FREQ_W-1]};
  assign {code_carry, code_frac_nxt} = {1'b0, code_frac_r} + {1'b0, code_word_r};
  assign early_sum = {1'b0, code_frac_r} + {1'b0, half_r};
  assign early_next = early_sum[PHASE_W];
  assign late_prev = code_frac_r < half_r;

  assign step_wrap = code_carry && (chip_r == LAST_CHIP);
  assign step_half = code_carry && (chip_r == MID_CHIP - 1'b1);
  assign chip_step = (chip_r == LAST_CHIP) ? '0 : chip_r + 1'b1;
  assign epoch_step = epoch_r + 1'b1;
  assign lfsr_p_step = {lfsr_p_r[LFSR_W-2:0], lfsr_p_r[4] ^ lfsr_p_r[8]};
  assign lfsr_n_step = {lfsr_n_r[LFSR_W-2:0], lfsr_n_r[3] ^ lfsr_n_r[8]};

  always_comb begin
    o_nco_cur.carr_cycles = carr_cycles;
    o_nco_cur.carr_frac = carr_frac_r;
    o_nco_cur.epoch = epoch_r;
    o_nco_cur.chip = chip_r;
    o_nco_cur.code_frac = code_frac_r;
    o_nco_cur.lfsr_p = lfsr_p_r;
    o_nco_cur.lfsr_n = lfsr_n_r;
  end

  assign o_wrap = step_wrap;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      carr_cycles_r <= i_start_nco.carr_cycles;
      carr_step_r <= '0;
      carr_frac_r <= i_start_nco.carr_frac;
      code_frac_r <= i_start_nco.code_frac;
      chip_r <= i_start_nco.chip;
      epoch_r <= i_start_nco.epoch;
      lfsr_p_r <= i_start_nco.lfsr_p;
      lfsr_n_r <= i_start_nco.lfsr_n;
      carr_word_r <= i_start_words.carr_word;
      code_word_r <= i_start_words.code_word;
      half_r <= {i_start_half_spacing, {(PHASE_W - HALF_SPACING_W) {1'b0}}};
      seed_r <= i_start_acc;
      blank_seed_r <= i_start_blank;
    end else if (i_issue) begin
      carr_cycles_r <= carr_cycles;
      carr_step_r   <= carr_step;
      carr_frac_r   <= carr_frac_sum[PHASE_W-1:0];
      code_frac_r   <= code_frac_nxt;
      if (code_carry) begin
        chip_r   <= chip_step;
        lfsr_p_r <= lfsr_p_step;
        lfsr_n_r <= lfsr_n_step;
      end
      if (step_wrap) begin
        epoch_r <= epoch_step;
      end
    end
  end

  // Stage 1: chips and table index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      s1_tag_r.bad <= i_bad;
      s1_tag_r.offset <= i_offset;
      s1_tag_r.first <= i_first;
      s1_tag_r.last <= i_last;
      s1_tag_r.latch <= i_latch;
      s1_tag_r.slot <= i_slot;
      s1_tag_r.wrap <= step_wrap;
      s1_tag_r.half <= step_half;
      s1_tag_r.first_half <= chip_r < MID_CHIP;
      s1_tag_r.flag <= i_flag;
      s1_tag_r.epoch <= epoch_step;
      s1_tag_r.early <= early_next ? lfsr_p_r[5] : lfsr_p_r[6];
      s1_tag_r.prompt <= lfsr_p_r[6];
      s1_tag_r.late <= late_prev ? lfsr_p_r[7] : lfsr_p_r[6];
      s1_tag_r.noise <= lfsr_n_r[8];
      s1_sample_r <= i_sample;
      s1_index_r <= carr_frac_r[PHASE_W-1-:SINCOS_IDX_W];
    end
  end

  // Stage 2: table lookup
  jsh_sincos_rom u_sincos (
      .i_index(s1_index_r),
      .o_cos  (rom_cos),
      .o_sin  (rom_sin)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_tag_r <= s1_tag_r;
      s2_vi_r  <= code_value(s1_sample_r.i);
      s2_vq_r  <= code_value(s1_sample_r.q);
      s2_cos_r <= rom_cos;
      s2_sin_r <= rom_sin;
    end
  end

  // Stage 3: carrier wipe-off
  assign prod_i_cos = s2_vi_r * s2_cos_r;
  assign prod_q_sin = s2_vq_r * s2_sin_r;
  assign prod_q_cos = s2_vq_r * s2_cos_r;
  assign prod_i_sin = s2_vi_r * s2_sin_r;
  assign wipe_i = WIPE_W'(prod_i_cos) + WIPE_W'(prod_q_sin);
  assign wipe_q = WIPE_W'(prod_q_cos) - WIPE_W'(prod_i_sin);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_tag_r <= s2_tag_r;
      s3_wi_r  <= s2_tag_r.flag ? '0 : wipe_i;
      s3_wq_r  <= s2_tag_r.flag ? '0 : wipe_q;
    end
  end

  // Accumulate, copy H at chip 256, dump and clear at the epoch
  function automatic acc_t despread(input acc_t base, input logic chip, input wipe_t value);
    acc_t term;
    term = ACC_W'(value);
    return chip ? base - term : base + term;
  endfunction

  assign acc_base = s3_tag_r.first ? seed_r : acc_r;

  always_comb begin
    acc_sum = acc_base;
    if (!s3_tag_r.bad) begin
      acc_sum.e_i = despread(acc_base.e_i, s3_tag_r.early, s3_wi_r);
      acc_sum.e_q = despread(acc_base.e_q, s3_tag_r.early, s3_wq_r);
      acc_sum.p_i = despread(acc_base.p_i, s3_tag_r.prompt, s3_wi_r);
      acc_sum.p_q = despread(acc_base.p_q, s3_tag_r.prompt, s3_wq_r);
      acc_sum.l_i = despread(acc_base.l_i, s3_tag_r.late, s3_wi_r);
      acc_sum.l_q = despread(acc_base.l_q, s3_tag_r.late, s3_wq_r);
      acc_sum.n_i = despread(acc_base.n_i, s3_tag_r.noise, s3_wi_r);
      acc_sum.n_q = despread(acc_base.n_q, s3_tag_r.noise, s3_wq_r);
      if (s3_tag_r.half) begin
        acc_sum.h_i = acc_sum.p_i;
        acc_sum.h_q = acc_sum.p_q;
      end
    end
  end

  assign acc_nxt = s3_tag_r.wrap ? '0 : acc_sum;

  // Count the sample in its half-epoch
  assign blank_base = s3_tag_r.first ? blank_seed_r : blank_r;

  always_comb begin
    blank_sum = blank_base;
    if (!s3_tag_r.bad) begin
      if (s3_tag_r.first_half) begin
        blank_sum.first_samples = blank_base.first_samples + 1'b1;
        blank_sum.first_blanked = blank_base.first_blanked + BLANK_COUNT_W'(s3_tag_r.flag);
      end else begin
        blank_sum.second_samples = blank_base.second_samples + 1'b1;
        blank_sum.second_blanked = blank_base.second_blanked + BLANK_COUNT_W'(s3_tag_r.flag);
      end
    end
  end

  assign blank_nxt = s3_tag_r.wrap ? '0 : blank_sum;

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      acc_r   <= acc_nxt;
      blank_r <= blank_nxt;
    end
  end

  assign o_end_valid = s3_valid_r;
  assign o_end_bad = s3_tag_r.bad;
  assign o_end_offset = s3_tag_r.offset;
  assign o_end_first = s3_tag_r.first;
  assign o_end_last = s3_tag_r.last;
  assign o_end_latch = s3_tag_r.latch;
  assign o_end_slot = s3_tag_r.slot;
  assign o_end_dump = s3_tag_r.wrap;
  assign o_end_epoch = s3_tag_r.epoch;
  assign o_end_dump_acc = acc_sum;
  assign o_end_dump_blank = blank_sum;
  assign o_acc = acc_r;
  assign o_blank = blank_r;

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  property p_start_not_issue;
    @(posedge i_clk) disable iff (!reset_done) !(i_start && i_issue);
  endproperty
  a_start_not_issue :
  assert property (p_start_not_issue)
  else $error("block start and sample issue in one cycle");

  property p_wipe_range;
    @(posedge i_clk) disable iff (!reset_done) s3_valid_r |-> (s3_wi_r <= 930 && s3_wi_r >= -930 && s3_wq_r <= 930 && s3_wq_r >= -930);
  endproperty
  a_wipe_range :
  assert property (p_wipe_range)
  else $error("wiped sample out of range");

  property p_first_seeds;
    @(posedge i_clk) disable iff (!past_valid) i_issue && i_first |-> $past(
        i_start
    );
  endproperty
  a_first_seeds :
  assert property (p_first_seeds)
  else $error("first sample of a block not right after its start");

  property p_flag_wipes_zero;
    @(posedge i_clk) disable iff (!reset_done) s3_valid_r && s3_tag_r.flag |-> s3_wi_r == '0 && s3_wq_r == '0;
  endproperty
  a_flag_wipes_zero :
  assert property (p_flag_wipes_zero)
  else $error("flagged sample reached the accumulators");

  property p_blanked_within_samples;
    @(posedge i_clk) disable iff (!reset_done)
        s3_valid_r |-> blank_sum.first_blanked <= blank_sum.first_samples &&
        blank_sum.second_blanked <= blank_sum.second_samples;
  endproperty
  a_blanked_within_samples :
  assert property (p_blanked_within_samples)
  else $error("more flagged samples than samples in a half-epoch");
`endif

endmodule
