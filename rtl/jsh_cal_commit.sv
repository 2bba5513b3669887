// Results and commit of a calibration run
//
// Results of the loop processor mark their slots solved and fill the slot
// tables batch by batch. Once the last batch is solved we ask the NCO bank to
// commit the tables at the next TIC, and a refused commit is asked again for
// the TIC after, until it is taken or the run is aborted.
module jsh_cal_commit
  import jsh_pkg::*;
#(
    parameter int BAND = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input logic                  i_clear,
    input logic                  i_live,
    input logic                  i_request,
    input logic                  i_commit,
    input logic                  i_aborting,
    input logic [      CH_W-1:0] i_base,
    input logic [SLOT_IDX_W-1:0] i_batch_first,
    input logic [           3:0] i_batch_size,
    input logic [ TIC_NUM_W-1:0] i_tic_count,

    // Calibration results
    input logic        i_result_valid,
    input cal_result_t i_result,

    // NCO commit, held until answered
    output logic        o_commit_valid,
    output cal_commit_t o_commit,
    input  logic        i_commit_done,
    input  cmd_result_e i_commit_result,

    output logic [NUM_SLOTS-1:0] o_solved,
    output logic                 o_committed,
    output logic [TIC_NUM_W-1:0] o_commit_tic
);

  localparam logic [BAND_W-1:0] BAND_ID = BAND_W'(BAND);

  logic result_take;
  logic [NUM_SLOTS-1:0] solved_r;
  logic [NUM_SLOTS-1:0][BIAS_W-1:0] code_bias;
  logic [NUM_SLOTS-1:0][BIAS_W-1:0] carr_bias;
  logic committed_r;
  logic [TIC_NUM_W-1:0] tic_count_r;
  logic [TIC_NUM_W-1:0] commit_tic_r;
  logic [TIC_NUM_W-1:0] commit_req_tic_r;

  // Results of the running batch
  jsh_cal_results #(
      .BAND(BAND)
  ) u_results (
      .i_clk         (i_clk),
      .i_live        (i_live),
      .i_base        (i_base),
      .i_batch_first (i_batch_first),
      .i_batch_size  (i_batch_size),
      .i_result_valid(i_result_valid),
      .i_result      (i_result),
      .o_take        (result_take),
      .o_code_bias   (code_bias),
      .o_carr_bias   (carr_bias)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solved_r <= '0;
      committed_r <= 1'b0;
      tic_count_r <= '0;
      commit_tic_r <= '0;
      commit_req_tic_r <= '0;
    end else begin
      tic_count_r <= i_tic_count;

      if (result_take) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (int'(i_result.slot) == slot) begin
            solved_r[slot] <= 1'b1;
          end
        end
      end

      if (i_clear) begin
        solved_r <= '0;
        committed_r <= 1'b0;
      end

      if (i_request) begin
        commit_req_tic_r <= tic_count_r + 1'b1;
      end

      if (i_commit && i_commit_done) begin
        if (i_commit_result == CMD_OK) begin
          committed_r  <= 1'b1;
          commit_tic_r <= o_commit.tic;
        end else if (!i_aborting) begin
          commit_req_tic_r <= tic_count_r + 1'b1;
        end
      end
    end
  end

  assign o_commit_valid = i_commit;
  assign o_commit.band = BAND_ID;
  assign o_commit.tic = commit_req_tic_r;
  assign o_commit.code_bias = code_bias;
  assign o_commit.carr_bias = carr_bias;

  assign o_solved = solved_r;
  assign o_committed = committed_r;
  assign o_commit_tic = commit_tic_r;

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

  property p_commit_held;
    @(posedge i_clk) disable iff (!past_valid) o_commit_valid && !i_commit_done |=> o_commit_valid && $stable(
        o_commit
    );
  endproperty
  a_commit_held :
  assert property (p_commit_held);

  // A commit is made only with every slot solved and never after an abort
  property p_commit_complete;
    @(posedge i_clk) disable iff (!reset_done) o_commit_valid |-> solved_r == '1;
  endproperty
  a_commit_complete :
  assert property (p_commit_complete);
`endif

endmodule
