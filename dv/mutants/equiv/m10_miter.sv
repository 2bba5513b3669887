// Bias table and its M10 mutant on the same inputs, every output compared after a reset
module m10_miter
  import jsh_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_stage_write,
    input logic                                    i_stage_carrier,
    input slot_idx_t                               i_stage_slot,
    input logic signed [   BIAS_W-1:0]             i_stage_value,
    input logic                                    i_commit,
    input logic        [TIC_NUM_W-1:0]             i_commit_tic,
    input logic        [TIC_NUM_W-1:0]             i_tic_count,
    input logic                                    i_load,
    input logic        [NUM_SLOTS-1:0][BIAS_W-1:0] i_load_code,
    input logic        [NUM_SLOTS-1:0][BIAS_W-1:0] i_load_carr,
    input slot_idx_t                               i_read_slot,
    input slot_idx_t                               i_lookup_slot,
    input logic        [TIC_NUM_W-1:0]             i_lookup_tic
);

  typedef struct packed {
    logic pending;
    logic busy;
    logic [TIC_NUM_W-1:0] newest_tic;
    logic committed;
    logic signed [BIAS_W-1:0] stage_code;
    logic signed [BIAS_W-1:0] stage_carr;
    logic signed [BIAS_W-1:0] newest_code;
    logic signed [BIAS_W-1:0] newest_carr;
    bias_rsp_t lookup;
  } outputs_t;

  outputs_t design_out;
  outputs_t mutant_out;

  jsh_bias_table u_design (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stage_write  (i_stage_write),
      .i_stage_carrier(i_stage_carrier),
      .i_stage_slot   (i_stage_slot),
      .i_stage_value  (i_stage_value),
      .i_commit       (i_commit),
      .i_commit_tic   (i_commit_tic),
      .i_tic_count    (i_tic_count),
      .i_load         (i_load),
      .i_load_code    (i_load_code),
      .i_load_carr    (i_load_carr),
      .o_pending      (design_out.pending),
      .o_busy         (design_out.busy),
      .o_newest_tic   (design_out.newest_tic),
      .o_committed    (design_out.committed),
      .i_read_slot    (i_read_slot),
      .o_stage_code   (design_out.stage_code),
      .o_stage_carr   (design_out.stage_carr),
      .o_newest_code  (design_out.newest_code),
      .o_newest_carr  (design_out.newest_carr),
      .i_lookup_slot  (i_lookup_slot),
      .i_lookup_tic   (i_lookup_tic),
      .o_lookup       (design_out.lookup)
  );

  jsh_bias_table_m10 u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stage_write  (i_stage_write),
      .i_stage_carrier(i_stage_carrier),
      .i_stage_slot   (i_stage_slot),
      .i_stage_value  (i_stage_value),
      .i_commit       (i_commit),
      .i_commit_tic   (i_commit_tic),
      .i_tic_count    (i_tic_count),
      .i_load         (i_load),
      .i_load_code    (i_load_code),
      .i_load_carr    (i_load_carr),
      .o_pending      (mutant_out.pending),
      .o_busy         (mutant_out.busy),
      .o_newest_tic   (mutant_out.newest_tic),
      .o_committed    (mutant_out.committed),
      .i_read_slot    (i_read_slot),
      .o_stage_code   (mutant_out.stage_code),
      .o_stage_carr   (mutant_out.stage_carr),
      .o_newest_code  (mutant_out.newest_code),
      .o_newest_carr  (mutant_out.newest_carr),
      .i_lookup_slot  (i_lookup_slot),
      .i_lookup_tic   (i_lookup_tic),
      .o_lookup       (mutant_out.lookup)
  );

  // Both copies start from an arbitrary state and see a reset at the first edge
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  always_comb begin
    if (started) assert (design_out == mutant_out);
  end

endmodule
