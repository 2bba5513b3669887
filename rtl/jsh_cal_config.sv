// Generator configuration of one calibration band
//
// A start copies the band's slot table, and a small serial engine then forms
// the grid step G by restoring division, the first slot number times the
// spacing by shift and add, and for each slot in turn its carrier offset
// q(m) x G and its carrier word. No step multiplies more than one bit at a
// time, and each partial product is selected into a flop one step before it
// is added, because a full product in one cycle, and later the selection in
// front of the adder, left the configuration short of the clock margin. The
// words feed the generator on the ADC clock without synchronizers.
module jsh_cal_config
  import jsh_pkg::*;
  import jsh_cal_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_load,
    input logic            i_step,
    input slot_cfg_t       i_slot_cfg,
    input logic      [3:0] i_count,
    input logic      [7:0] i_window,
    input logic            i_grid20,

    output logic                                     o_ready,
    output logic        [NUM_SLOTS-1:0][FREQ_W-1:0] o_words,
    output logic        [NUM_SLOTS-1:0][FREQ_W-1:0] o_offsets,
    output logic        [NUM_SLOTS-1:0][       3:0] o_batch,
    output logic        [   FREQ_W-1:0]             o_chip_rate,
    output logic        [           7:0]             o_window,
    output logic        [           3:0]             o_batches
);

  localparam int SLOT_W = SLOT_IDX_W;
  localparam int NUMER_W = FREQ_W + 2;
  localparam int DIVISOR_W = 15;
  localparam int GRID_W = 22;
  localparam int STEP_W = 5;
  localparam logic [DIVISOR_W-1:0] DIVISOR10 = DIVISOR_W'(1022 * 10);
  localparam logic [DIVISOR_W-1:0] DIVISOR20 = DIVISOR_W'(1022 * 20);

  typedef enum logic [2:0] {
    C_IDLE,
    C_DIVIDE,
    C_TERM,
    C_OFFSET,
    C_WORD,
    C_DONE
  } config_state_e;

  config_state_e state_r;
  logic [FREQ_W-1:0] spacing_r;
  logic [FREQ_W-1:0] base_word_r;
  logic signed [SLOT_NUM_W-1:0] first_slot_r;
  logic [3:0] count_r;
  logic grid20_r;

  // Restoring division for G = floor((2 R + 511 N) / (1022 N))
  logic [NUMER_W-1:0] numer_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [GRID_W-1:0] grid_r;
  logic [5:0] bit_r;
  logic [DIVISOR_W:0] trial;
  logic [DIVISOR_W-1:0] divisor;

  assign divisor = grid20_r ? DIVISOR20 : DIVISOR10;
  assign trial = {remainder_r, numer_r[NUMER_W-1]} - {1'b0, divisor};

  // Shift and add products
  logic [FREQ_W-1:0] addend_r;
  logic [FREQ_W-1:0] term_r;
  logic term_carry_r;
  logic [FREQ_W-1:0] product_r;
  logic [FREQ_W-1:0] product_sum;
  logic [STEP_W-1:0] multiplier_r;
  logic [2:0] product_bit_r;

  // Slot walk
  logic [FREQ_W-1:0] word_acc_r;
  logic [SLOT_W-1:0] slot_r;
  logic [3:0] member_r;
  logic [3:0] batch_r;

  assign product_sum = product_r + term_r + FREQ_W'(term_carry_r);

  // Offset step of the member's batch position
  logic [STEP_W-1:0] step;

  always_comb begin
    step = '0;
    for (int member = 0; member < 10; member++) begin
      if (!grid20_r && int'(member_r) == member) step = CAL_CARRIER_STEP10[member];
    end
    for (int member = 0; member < NUM_SLOTS; member++) begin
      if (grid20_r && int'(member_r) == member) step = CAL_CARRIER_STEP20[member];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
      spacing_r <= '0;
      base_word_r <= '0;
      first_slot_r <= '0;
      count_r <= '0;
      grid20_r <= 1'b0;
      numer_r <= '0;
      remainder_r <= '0;
      grid_r <= '0;
      bit_r <= '0;
      addend_r <= '0;
      term_r <= '0;
      term_carry_r <= 1'b0;
      product_r <= '0;
      multiplier_r <= '0;
      product_bit_r <= '0;
      word_acc_r <= '0;
      slot_r <= '0;
      member_r <= '0;
      batch_r <= '0;
    end else if (i_load) begin
      state_r <= C_DIVIDE;
      spacing_r <= i_slot_cfg.spacing;
      base_word_r <= i_slot_cfg.base;
      first_slot_r <= i_slot_cfg.first_slot;
      count_r <= i_count;
      grid20_r <= i_grid20;
      numer_r <= {i_slot_cfg.chip_rate, 1'b0} + NUMER_W'(i_grid20 ? 511 * 20 : 511 * 10);
      remainder_r <= '0;
      grid_r <= '0;
      bit_r <= '0;
      slot_r <= '0;
      member_r <= '0;
      batch_r <= '0;
    end else if (i_step) begin
      case (state_r)
        C_DIVIDE: begin
          numer_r <= numer_r << 1;
          bit_r <= bit_r + 1'b1;
          if (!trial[DIVISOR_W]) begin
            remainder_r <= trial[DIVISOR_W-1:0];
            grid_r <= {grid_r[GRID_W-2:0], 1'b1};
          end else begin
            remainder_r <= {remainder_r[DIVISOR_W-2:0], numer_r[NUMER_W-1]};
            grid_r <= {grid_r[GRID_W-2:0], 1'b0};
          end
          if (int'(bit_r) == NUMER_W - 1) begin
            state_r <= C_TERM;
            addend_r <= spacing_r << 1;
            term_r <= first_slot_r[0] ? spacing_r : '0;
            term_carry_r <= 1'b0;
            product_r <= '0;
            multiplier_r <= STEP_W'(first_slot_r) >> 1;
            product_bit_r <= '0;
          end
        end

        // First slot number times the spacing, the sign bit weighing -16. Step
        // k adds the term of bit k and selects that of bit k + 1, and the sign
        // bit's term is the complement with a carry in.
        C_TERM: begin
          product_r <= product_sum;
          if (product_bit_r == 3'(SLOT_NUM_W - 2)) begin
            term_r <= multiplier_r[0] ? ~addend_r : '0;
            term_carry_r <= multiplier_r[0];
          end else begin
            term_r <= multiplier_r[0] ? addend_r : '0;
            term_carry_r <= 1'b0;
          end
          addend_r <= addend_r << 1;
          multiplier_r <= multiplier_r >> 1;
          product_bit_r <= product_bit_r + 1'b1;
          if (product_bit_r == 3'(SLOT_NUM_W - 1)) begin
            state_r <= C_OFFSET;
            product_bit_r <= '0;
          end
        end

        // q(m) x G of the slot, then its word
        C_OFFSET: begin
          if (product_bit_r == '0) begin
            if (slot_r == '0) begin
              word_acc_r <= base_word_r + product_r;
            end
            addend_r <= FREQ_W'(grid_r) << 1;
            multiplier_r <= step >> 1;
            term_r <= step[0] ? FREQ_W'(grid_r) : '0;
            term_carry_r <= 1'b0;
            product_r <= '0;
            product_bit_r <= 3'd1;
          end else begin
            product_r <= product_sum;
            term_r <= multiplier_r[0] ? addend_r : '0;
            addend_r <= addend_r << 1;
            multiplier_r <= multiplier_r >> 1;
            product_bit_r <= product_bit_r + 1'b1;
            if (product_bit_r == 3'(STEP_W)) state_r <= C_WORD;
          end
        end

        C_WORD: begin
          word_acc_r <= word_acc_r + spacing_r;
          product_bit_r <= '0;
          if (member_r == count_r - 1'b1) begin
            member_r <= '0;
            batch_r  <= batch_r + 1'b1;
          end else begin
            member_r <= member_r + 1'b1;
          end
          slot_r  <= slot_r + 1'b1;
          state_r <= (int'(slot_r) == NUM_SLOTS - 1) ? C_DONE : C_OFFSET;
        end

        default: ;
      endcase
    end
  end

  // These flops are left out of the core reset: the generator keeps stepping
  // with them until it has seen the enable drop, and zeroed words would freeze
  // its last samples.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_load) begin
      o_chip_rate <= i_slot_cfg.chip_rate;
      o_window <= i_window;
    end
    if (i_rst_n && i_step && state_r == C_WORD) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (int'(slot_r) == slot) begin
          o_words[slot]   <= word_acc_r + product_r;
          o_offsets[slot] <= product_r;
          o_batch[slot]   <= batch_r;
        end
      end
      if (int'(slot_r) == NUM_SLOTS - 1) begin
        o_batches <= batch_r + 1'b1;
      end
    end
  end

  assign o_ready = state_r == C_DONE;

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

  property p_no_load_in_step;
    @(posedge i_clk) disable iff (!reset_done) !(i_load && i_step);
  endproperty
  a_no_load_in_step :
  assert property (p_no_load_in_step);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_load |-> i_count != '0 && int'(i_count) <= NUM_SLOTS);
`endif

endmodule
