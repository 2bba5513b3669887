// AGC magnitude histograms of one band
module jsh_agc
  import jsh_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input sample_t               i_sample,
    input logic    [COUNT_W-1:0] i_window,

    output logic [3:0][COUNT_W-1:0] o_counts_i,
    output logic [3:0][COUNT_W-1:0] o_counts_q
);

  logic [        3:0][COUNT_W-1:0] bins_i_r;
  logic [        3:0][COUNT_W-1:0] bins_i_nxt;
  logic [        3:0][COUNT_W-1:0] bins_q_r;
  logic [        3:0][COUNT_W-1:0] bins_q_nxt;
  logic [        3:0][COUNT_W-1:0] counts_i_r;
  logic [        3:0][COUNT_W-1:0] counts_q_r;
  logic [COUNT_W-1:0]              seen_r;
  logic [COUNT_W-1:0]              seen_plus_one;
  logic                            window_end;
  logic [        3:0]              hit_i;
  logic [        3:0]              hit_q;

  // Canonical magnitude m = (|v| - 1) / 2 is the code, or its complement
  // for a negative code. Bins are m = 0, 1, 2..3 and 4..7.
  function automatic logic [3:0] bin_of(input code_t code);
    logic [2:0] magnitude;
    magnitude = code[3] ? ~code[2:0] : code[2:0];
    bin_of = '0;
    if (magnitude[2]) begin
      bin_of[3] = 1'b1;
    end else if (magnitude[1]) begin
      bin_of[2] = 1'b1;
    end else if (magnitude[0]) begin
      bin_of[1] = 1'b1;
    end else begin
      bin_of[0] = 1'b1;
    end
  endfunction

  assign hit_i = bin_of(i_sample.i);
  assign hit_q = bin_of(i_sample.q);
  assign seen_plus_one = seen_r + 1'b1;
  assign window_end = i_valid && (seen_plus_one >= i_window);

  always_comb begin
    for (int bin = 0; bin < 4; bin++) begin
      bins_i_nxt[bin] = bins_i_r[bin] + COUNT_W'(hit_i[bin]);
      bins_q_nxt[bin] = bins_q_r[bin] + COUNT_W'(hit_q[bin]);
    end
  end

  // Running window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bins_i_r <= '0;
      bins_q_r <= '0;
      seen_r   <= '0;
    end else if (window_end) begin
      bins_i_r <= '0;
      bins_q_r <= '0;
      seen_r   <= '0;
    end else if (i_valid) begin
      bins_i_r <= bins_i_nxt;
      bins_q_r <= bins_q_nxt;
      seen_r   <= seen_plus_one;
    end
  end

  // Copy of the last complete window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counts_i_r <= '0;
      counts_q_r <= '0;
    end else if (window_end) begin
      counts_i_r <= bins_i_nxt;
      counts_q_r <= bins_q_nxt;
    end
  end

  assign o_counts_i = counts_i_r;
  assign o_counts_q = counts_q_r;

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

  // Every sample lands in exactly one bin per component
  assert property (@(posedge i_clk) disable iff (!reset_done) $onehot(hit_i) && $onehot(hit_q));

  // Each component's bins add up to the samples seen in the window
  assert property (@(posedge i_clk) disable iff (!reset_done)
    (bins_i_r[0] + bins_i_r[1] + bins_i_r[2] + bins_i_r[3] == seen_r) &&
    (bins_q_r[0] + bins_q_r[1] + bins_q_r[2] + bins_q_r[3] == seen_r));
`endif

endmodule
