// Results of the running calibration batch of one band
//
// A result of the loop processor is taken when its band, channel and slot index
// belong to the running batch. We keep the negated code offset, saturated, and
// the carrier phase of every slot for the commit.
module jsh_cal_results
  import jsh_pkg::*;
#(
    parameter int BAND = 0
) (
    input logic i_clk,

    input logic                  i_live,
    input logic [      CH_W-1:0] i_base,
    input logic [SLOT_IDX_W-1:0] i_batch_first,
    input logic [           3:0] i_batch_size,

    input logic        i_result_valid,
    input cal_result_t i_result,

    output logic                             o_take,
    output logic [NUM_SLOTS-1:0][BIAS_W-1:0] o_code_bias,
    output logic [NUM_SLOTS-1:0][BIAS_W-1:0] o_carr_bias
);

  localparam int SLOT_W = SLOT_IDX_W;
  localparam logic [BAND_W-1:0] BAND_ID = BAND_W'(BAND);

  logic member_valid;
  logic [CH_W-1:0] offset;
  logic [SLOT_W:0] slot_expected;
  logic signed [BIAS_W-1:0] negated_tau;

  assign offset = i_result.ch - i_base;
  assign slot_expected = (SLOT_W + 1)'(i_batch_first) + (SLOT_W + 1)'(offset);

  always_comb begin
    member_valid = 1'b0;
    for (int member = 0; member < NUM_SLOTS; member++) begin
      if (int'(offset) == member && member < int'(i_batch_size)) begin
        member_valid = 1'b1;
      end
    end
  end

  assign o_take = i_result_valid && i_result.band == BAND_ID && member_valid && i_live &&
      slot_expected == (SLOT_W + 1)'(i_result.slot);
  assign negated_tau = (i_result.code_bias == -16'sd32768) ? 16'sd32767 : -i_result.code_bias;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (o_take && int'(i_result.slot) == slot) begin
        o_code_bias[slot] <= negated_tau;
        o_carr_bias[slot] <= i_result.carr_bias;
      end
    end
  end

endmodule
