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

  // The output compare alone is not inductive, so we also assert how the two
  // copies relate inside. The pointers differ and each bank of the design
  // holds what the other bank of the mutant holds.
  always_comb begin
    if (started) begin
      assert (u_design.newest_r != u_mutant.newest_r);
      for (int bank = 0; bank < 2; bank++) begin
        assert (u_design.bank_tic_r[bank] == u_mutant.bank_tic_r[1-bank]);
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          assert (u_design.bank_code_r[bank][slot] == u_mutant.bank_code_r[1-bank][slot]);
          assert (u_design.bank_carr_r[bank][slot] == u_mutant.bank_carr_r[1-bank][slot]);
        end
      end
    end
  end

  // Other registers equal
  always_comb begin
    if (started) begin
      assert (u_design.committed_once_r == u_mutant.committed_once_r);
      assert (u_design.pending_r == u_mutant.pending_r);
      assert (u_design.busy_fresh_r == u_mutant.busy_fresh_r);
      assert (u_design.busy_until_r == u_mutant.busy_until_r);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assert (u_design.stage_code_r[slot] == u_mutant.stage_code_r[slot]);
        assert (u_design.stage_carr_r[slot] == u_mutant.stage_carr_r[slot]);
      end
    end
  end

endmodule
