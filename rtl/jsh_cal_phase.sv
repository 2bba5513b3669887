// Generator code and carrier phase at a channel start sample
//
// Given the signed generator sample K of a batch start, we form K x R for the
// code and K x W(i) for the 14 carriers in one multiplier pipeline, one product
// a cycle, on the magnitude of K and negated after. The code product gives the
// chip index (X mod 511, by folding the 9-bit digits of X since 2^9 = 1 modulo
// 511) and the code fraction, and each carrier product plus its Newman phase
// gives a start fraction.
module jsh_cal_phase
  import jsh_pkg::*;
  import jsh_cal_tables_pkg::*;
#(
    parameter int K_W = 28
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_start,
    input logic signed [K_W-1:0]            i_k,
    input logic [   FREQ_W-1:0]             i_chip_rate,
    input logic [NUM_SLOTS-1:0][FREQ_W-1:0] i_carr_words,

    output logic                               o_done,
    output logic [CHIP_IDX_W-1:0]              o_chip,
    output logic [   PHASE_W-1:0]              o_code_frac,
    output logic [ NUM_SLOTS-1:0][PHASE_W-1:0] o_carr_frac
);

  localparam int HALF_W = 16;
  localparam int BYTE_W = 8;
  localparam int MAG_W = K_W - 1;
  localparam int K_HIGH_W = MAG_W - HALF_W;
  localparam int PRODUCT_W = MAG_W + FREQ_W;
  localparam int CHIPS_W = PRODUCT_W - FREQ_W;
  localparam int ITEMS = NUM_SLOTS + 1;
  localparam int ITEM_W = $clog2(ITEMS + 1);
  localparam int DIGIT_W = CHIP_IDX_W;
  localparam int SUM_W = DIGIT_W + 2;
  localparam logic [SUM_W-1:0] MODULUS = SUM_W'(CODE_LEN);
  localparam logic [SUM_W-1:0] TWICE_MODULUS = SUM_W'(2 * CODE_LEN);
  localparam logic [SUM_W-1:0] THRICE_MODULUS = SUM_W'(3 * CODE_LEN);
  localparam int STAGES = 6;

  // Item 0 is the code product, item i + 1 the carrier of slot index i
  logic issuing_r;
  logic [ITEM_W-1:0] issue_item_r;
  logic [MAG_W-1:0] k_r;
  logic negative_r;
  logic [FREQ_W-1:0] operand;

  always_comb begin
    operand = i_chip_rate;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (int'(issue_item_r) == slot + 1) begin
        operand = i_carr_words[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      issue_item_r <= '0;
      k_r <= '0;
      negative_r <= 1'b0;
    end else if (i_start) begin
      issuing_r <= 1'b1;
      issue_item_r <= '0;
      k_r <= MAG_W'(i_k < 0 ? -i_k : i_k);
      negative_r <= i_k < 0;
    end else if (issuing_r) begin
      issue_item_r <= issue_item_r + 1'b1;
      if (int'(issue_item_r) == ITEMS - 1) begin
        issuing_r <= 1'b0;
      end
    end
  end

  // Multiplier pipeline
  logic [STAGES-1:0] valid_r;
  logic [ITEM_W-1:0] item_r[STAGES];
  logic [FREQ_W-1:0] operand_r;
  logic [MAG_W-1:0] k_stage_r;
  logic [HALF_W+BYTE_W-1:0] low_low_r[2];
  logic [HALF_W+BYTE_W-1:0] low_high_r[2];
  logic [K_HIGH_W+HALF_W-1:0] high_low_r;
  logic [K_HIGH_W+HALF_W-1:0] high_high_r;
  logic [2*HALF_W:0] middle_r;
  logic [2*HALF_W-1:0] low_r;
  logic [K_HIGH_W+HALF_W-1:0] high_r;
  logic [PRODUCT_W-1:0] partial_r;
  logic [K_HIGH_W+HALF_W-1:0] high2_r;
  logic [PRODUCT_W-1:0] product_r;
  logic [PHASE_W-1:0] fraction_r;
  logic [CHIPS_W-1:0] chips_r;
  logic [9:0] inverted_chips;
  logic [9:0] negated_chips;
  logic [PHASE_W-1:0] newman_r;

  assign inverted_chips = ~product_r[PHASE_W+:10];
  assign negated_chips = inverted_chips + 10'(product_r[PHASE_W-1:0] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], issuing_r};
    end
  end

  always_ff @(posedge i_clk) begin
    item_r[0] <= issue_item_r;
    for (int stage = 1; stage < STAGES; stage++) begin
      item_r[stage] <= item_r[stage-1];
    end

    // Operands, then the partial products
    operand_r <= operand;
    k_stage_r <= k_r;

    // The low half of K goes in by bytes, since a 16 x 16 product in one
    // cycle had no margin left
    for (int part = 0; part < 2; part++) begin
      low_low_r[part]  <= k_stage_r[part*BYTE_W+:BYTE_W] * operand_r[HALF_W-1:0];
      low_high_r[part] <= k_stage_r[part*BYTE_W+:BYTE_W] * operand_r[FREQ_W-1:HALF_W];
    end
    high_low_r <= k_stage_r[MAG_W-1:HALF_W] * operand_r[HALF_W-1:0];
    high_high_r <= k_stage_r[MAG_W-1:HALF_W] * operand_r[FREQ_W-1:HALF_W];

    // Middle sum
    middle_r <= (2 * HALF_W + 1)'(low_high_r[0]) + ((2 * HALF_W + 1)'(low_high_r[1]) << BYTE_W) +
        (2 * HALF_W + 1)'(high_low_r);
    low_r <= (2 * HALF_W)'(low_low_r[0]) + ((2 * HALF_W)'(low_low_r[1]) << BYTE_W);
    high_r <= high_high_r;

    // Low and middle, then the high product
    partial_r <= PRODUCT_W'(low_r) + (PRODUCT_W'(middle_r) << HALF_W);
    high2_r <= high_r;
    product_r <= partial_r + (PRODUCT_W'(high2_r) << (2 * HALF_W));

    // Negation for a start before the generator's first sample. Such a K lies
    // above -512, so the chip count is above -512 and ten bits of it are enough.
    if (negative_r) begin
      fraction_r <= ~product_r[PHASE_W-1:0] + 1'b1;
      chips_r <= CHIPS_W'(negated_chips);
    end else begin
      fraction_r <= product_r[PHASE_W-1:0];
      chips_r <= product_r[PRODUCT_W-1:PHASE_W];
    end
  end

  // Newman phase of the item in the last stage, picked one stage early so that
  // the slot decode stays off the carrier add
  always_ff @(posedge i_clk) begin
    newman_r <= '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (int'(item_r[STAGES-2]) == slot + 1) begin
        newman_r <= NEWMAN_PHASE[slot];
      end
    end
  end

  // Results
  logic product_valid;
  logic [ITEM_W-1:0] product_item;
  logic [SUM_W-1:0] digit_sum_r;
  logic fold_valid_r;
  logic [CHIP_IDX_W-1:0] remainder;

  assign product_valid = valid_r[STAGES-1];
  assign product_item = item_r[STAGES-1];

  // Fold the chip count to the code period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
    end else begin
      fold_valid_r <= product_valid && product_item == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_valid && product_item == '0) begin
      // A negative count X sits in ten bits as X + 1024, and X + 1022 has its remainder
      if (negative_r) begin
        digit_sum_r <= SUM_W'(chips_r[9:0]) - SUM_W'(2);
      end else begin
        digit_sum_r <= SUM_W'(chips_r[CHIPS_W-1:2*DIGIT_W]) +
            SUM_W'(chips_r[2*DIGIT_W-1:DIGIT_W]) + SUM_W'(chips_r[DIGIT_W-1:0]);
      end
      o_code_frac <= fraction_r;
    end
  end

  always_comb begin
    if (digit_sum_r >= THRICE_MODULUS) begin
      remainder = CHIP_IDX_W'(digit_sum_r - THRICE_MODULUS);
    end else if (digit_sum_r >= TWICE_MODULUS) begin
      remainder = CHIP_IDX_W'(digit_sum_r - TWICE_MODULUS);
    end else if (digit_sum_r >= MODULUS) begin
      remainder = CHIP_IDX_W'(digit_sum_r - MODULUS);
    end else begin
      remainder = CHIP_IDX_W'(digit_sum_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_valid_r) begin
      o_chip <= remainder;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (product_valid && int'(product_item) == slot + 1) begin
        o_carr_frac[slot] <= newman_r + fraction_r;
      end
    end
  end

  // The last carrier leaves the pipeline after the code fold
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= product_valid && int'(product_item) == ITEMS - 1;
    end
  end

  assign o_done = done_r;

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

  property p_no_restart;
    @(posedge i_clk) disable iff (!reset_done) i_start |-> !issuing_r && valid_r == '0;
  endproperty
  a_no_restart :
  assert property (p_no_restart);

  property p_chip_in_code;
    @(posedge i_clk) disable iff (!reset_done) o_done |-> int'(o_chip) < CODE_LEN;
  endproperty
  a_chip_in_code :
  assert property (p_chip_in_code);
`endif

endmodule
