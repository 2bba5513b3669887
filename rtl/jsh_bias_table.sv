// Staged and committed bias tables of one band
//
// The host writes the staged table, and a commit copies it into the older of
// two committed banks together with its first TIC. A lookup takes the newest
// bank whose first TIC is at or below the record's TIC, and the older bank
// otherwise.
module jsh_bias_table
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Staged writes
    input logic                     i_stage_write,
    input logic                     i_stage_carrier,
    input slot_idx_t                i_stage_slot,
    input logic signed [BIAS_W-1:0] i_stage_value,

    // Commit
    input logic                 i_commit,
    input logic [TIC_NUM_W-1:0] i_commit_tic,
    input logic [TIC_NUM_W-1:0] i_tic_count,

    // A commit with the load set takes these values into the staged table and
    // the committed bank in one cycle
    input logic                             i_load,
    input logic [NUM_SLOTS-1:0][BIAS_W-1:0] i_load_code,
    input logic [NUM_SLOTS-1:0][BIAS_W-1:0] i_load_carr,

    output logic                 o_pending,
    output logic                 o_busy,
    output logic [TIC_NUM_W-1:0] o_newest_tic,
    output logic                 o_committed,

    // Register reads
    input  slot_idx_t                i_read_slot,
    output logic signed [BIAS_W-1:0] o_stage_code,
    output logic signed [BIAS_W-1:0] o_stage_carr,
    output logic signed [BIAS_W-1:0] o_newest_code,
    output logic signed [BIAS_W-1:0] o_newest_carr,

    // Lookup by TIC
    input  slot_idx_t                 i_lookup_slot,
    input  logic      [TIC_NUM_W-1:0] i_lookup_tic,
    output bias_rsp_t                 o_lookup
);

  localparam int NUM_BANKS = 2;

  typedef logic signed [BIAS_W-1:0] bias_t;

  bias_t stage_code_r[NUM_SLOTS];
  bias_t stage_carr_r[NUM_SLOTS];
  bias_t bank_code_r[NUM_BANKS][NUM_SLOTS];
  bias_t bank_carr_r[NUM_BANKS][NUM_SLOTS];
  logic [TIC_NUM_W-1:0] bank_tic_r[NUM_BANKS];
  logic newest_r;
  logic committed_once_r;
  logic pending_r;
  logic [TIC_NUM_W:0] busy_until_r;
  logic busy_fresh_r;
  logic still_pending;
  logic lookup_bank;

  function automatic bias_t slot_entry(input bias_t table_in[NUM_SLOTS], input slot_idx_t slot);
    bias_t value;
    value = '0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (int'(slot) == index) value = table_in[index];
    end
    return value;
  endfunction

  // Staged table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        stage_code_r[slot] <= '0;
        stage_carr_r[slot] <= '0;
      end
    end else if (i_commit && i_load) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        stage_code_r[slot] <= i_load_code[slot];
        stage_carr_r[slot] <= i_load_carr[slot];
      end
    end else if (i_stage_write) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (int'(i_stage_slot) == slot) begin
          if (i_stage_carrier) begin
            stage_carr_r[slot] <= i_stage_value;
          end else begin
            stage_code_r[slot] <= i_stage_value;
          end
        end
      end
    end
  end

  // Commit into the older bank
  assign still_pending = {1'b0, i_tic_count} <= {1'b0, bank_tic_r[newest_r]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_r <= 1'b0;
      committed_once_r <= 1'b0;
      pending_r <= 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_tic_r[bank] <= '0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          bank_code_r[bank][slot] <= '0;
          bank_carr_r[bank][slot] <= '0;
        end
      end
    end else if (i_commit) begin
      newest_r <= !newest_r;
      committed_once_r <= 1'b1;
      pending_r <= 1'b1;
      bank_tic_r[!newest_r] <= i_commit_tic;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        bank_code_r[!newest_r][slot] <= i_load ? i_load_code[slot] : stage_code_r[slot];
        bank_carr_r[!newest_r][slot] <= i_load ? i_load_carr[slot] : stage_carr_r[slot];
      end
    end else if (pending_r && !still_pending) begin
      pending_r <= 1'b0;
    end
  end

  // Busy until the TIC after the committed one. The bound is formed a cycle
  // after the commit, from the bank it wrote, to keep the add off the late
  // commit select. The TIC count moves by one or back to 0 in a cycle, so the
  // table is busy in that cycle whatever the compare would say.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_fresh_r <= 1'b0;
      busy_until_r <= '0;
    end else begin
      busy_fresh_r <= i_commit;
      if (busy_fresh_r) busy_until_r <= {1'b0, bank_tic_r[newest_r]} + 1'b1;
    end
  end

  assign o_pending = pending_r;
  assign o_busy = committed_once_r && (busy_fresh_r || ({1'b0, i_tic_count} <= busy_until_r));
  assign o_newest_tic = bank_tic_r[newest_r];
  assign o_committed = pending_r && !still_pending && !i_commit;

  // Register reads
  assign o_stage_code = slot_entry(stage_code_r, i_read_slot);
  assign o_stage_carr = slot_entry(stage_carr_r, i_read_slot);
  assign o_newest_code = slot_entry(bank_code_r[newest_r], i_read_slot);
  assign o_newest_carr = slot_entry(bank_carr_r[newest_r], i_read_slot);

  // Lookup
  assign lookup_bank = (bank_tic_r[newest_r] <= i_lookup_tic) ? newest_r : !newest_r;

  always_comb begin
    o_lookup.code_bias = slot_entry(bank_code_r[lookup_bank], i_lookup_slot);
    o_lookup.carr_bias = slot_entry(bank_carr_r[lookup_bank], i_lookup_slot);
    o_lookup.table_tic = bank_tic_r[lookup_bank];
  end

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

  property p_commit_not_busy;
    @(posedge i_clk) disable iff (!reset_done) i_commit |-> !o_busy && (i_commit_tic >= i_tic_count);
  endproperty
  a_commit_not_busy :
  assert property (p_commit_not_busy)
  else $error("bias commit accepted while busy or late");

  property p_fresh_busy;
    @(posedge i_clk) disable iff (!reset_done)
        busy_fresh_r |-> {1'b0, i_tic_count} <= {1'b0, bank_tic_r[newest_r]} + 1'b1;
  endproperty
  a_fresh_busy :
  assert property (p_fresh_busy)
  else $error("TIC count passed a commit in the cycle after it");

  property p_stage_not_pending;
    @(posedge i_clk) disable iff (!reset_done) i_stage_write |-> !pending_r && !i_commit;
  endproperty
  a_stage_not_pending :
  assert property (p_stage_not_pending)
  else $error("staged bias written while a commit is pending");

  property p_banks_ordered;
    @(posedge i_clk) disable iff (!reset_done) bank_tic_r[!newest_r] <= bank_tic_r[newest_r];
  endproperty
  a_banks_ordered :
  assert property (p_banks_ordered)
  else $error("older bias bank newer than the newest");
`endif

endmodule
