// Generator configuration of one calibration band
//
// A start copies the band's slot table, and the carrier words of the 14 slots
// are then formed one a cycle as base + (first slot + i) x spacing, with the
// product of the first slot taken a cycle ahead. The words, the chip rate, the
// slot parity and the spread of the code phases feed the generator on the ADC
// clock without synchronizers.
module jsh_cal_config
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_load,
    input logic      i_step,
    input slot_cfg_t i_slot_cfg,
    input logic      i_spread,

    output logic                             o_ready,
    output logic [NUM_SLOTS-1:0][FREQ_W-1:0] o_words,
    output logic [   FREQ_W-1:0]             o_chip_rate,
    output logic                             o_first_odd,
    output logic                             o_spread
);

  localparam int SLOT_W = SLOT_IDX_W;

  logic [FREQ_W-1:0] spacing_r;
  logic [FREQ_W-1:0] base_word_r;
  logic signed [SLOT_NUM_W-1:0] first_slot_r;
  logic primed_r;
  logic term_ready_r;
  logic [FREQ_W-1:0] slot_term_r;
  logic [FREQ_W-1:0] word_acc_r;
  logic [SLOT_W-1:0] config_index_r;

  // Slot number times spacing, a cycle ahead of the first carrier word. The
  // multiply and the add in one cycle missed the clock.
  always_ff @(posedge i_clk) begin
    slot_term_r <= FREQ_W'($signed(first_slot_r) * $signed(spacing_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r <= '0;
      base_word_r <= '0;
      first_slot_r <= '0;
      primed_r <= 1'b0;
      term_ready_r <= 1'b0;
      word_acc_r <= '0;
      config_index_r <= '0;
    end else if (i_load) begin
      spacing_r <= i_slot_cfg.spacing;
      base_word_r <= i_slot_cfg.base;
      first_slot_r <= i_slot_cfg.first_slot;
      primed_r <= 1'b0;
      term_ready_r <= 1'b0;
      config_index_r <= '0;
    end else if (i_step) begin
      if (!term_ready_r) begin
        term_ready_r <= 1'b1;
      end else if (!primed_r) begin
        word_acc_r <= base_word_r + slot_term_r;
        primed_r   <= 1'b1;
      end else if (int'(config_index_r) < NUM_SLOTS) begin
        word_acc_r <= word_acc_r + spacing_r;
        config_index_r <= config_index_r + 1'b1;
      end
    end
  end

  // These flops are left out of the core reset: the generator keeps stepping
  // with them until it has seen the enable drop, and zeroed words would freeze
  // its last samples.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_load) begin
      o_chip_rate <= i_slot_cfg.chip_rate;
      o_first_odd <= i_slot_cfg.first_slot[0];
      o_spread <= i_spread;
    end
    if (i_rst_n && i_step && term_ready_r && primed_r) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (int'(config_index_r) == slot) begin
          o_words[slot] <= word_acc_r;
        end
      end
    end
  end

  assign o_ready = term_ready_r && primed_r && int'(config_index_r) >= NUM_SLOTS;

  // Assertions
`ifndef SYNTHESIS
  property p_no_load_in_step;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_step);
  endproperty
  a_no_load_in_step :
  assert property (p_no_load_in_step);
`endif

endmodule
