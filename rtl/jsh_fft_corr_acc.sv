// Power and noncoherent accumulation of the FFT correlator. Each cycle takes
// the two inverse FFT outputs of one lag (cells 2n and 2n + 1), squares them
// and adds them to the accumulator RAM, which holds both cells of a lag in one
// word. The first block of a row writes, later blocks add with saturation, and
// the sums of a row's last block also stream out to the peak logic.
module jsh_fft_corr_acc
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  cplx_t                    i_even,
    input  cplx_t                    i_odd,
    input  logic       [ PAIR_W-1:0] i_pair,
    input  logic                     i_last,
    input  frame_tag_t               i_tag,
    output logic                     o_valid,
    output logic       [ PAIR_W-1:0] o_pair,
    output logic       [POWER_W-1:0] o_even,
    output logic       [POWER_W-1:0] o_odd,
    output logic                     o_last,
    output frame_tag_t               o_tag,
    output logic                     o_idle
);

  localparam int SQUARE_W = 2 * FFT_DATA_W;

  typedef logic signed [SQUARE_W-1:0] square_t;

  function automatic logic [POWER_W-1:0] add_saturate(logic [POWER_W-1:0] sum,
                                                      logic [POWER_W-1:0] power);
    logic [POWER_W:0] total;
    total = {1'b0, sum} + {1'b0, power};
    return total[POWER_W] ? '1 : total[POWER_W-1:0];
  endfunction

  // Valid bits of stages 1 to 4
  logic valid1_r;
  logic valid2_r;
  logic valid3_r;
  logic valid4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      {valid4_r, valid3_r, valid2_r, valid1_r} <= '0;
    end else begin
      {valid4_r, valid3_r, valid2_r, valid1_r} <= {valid3_r, valid2_r, valid1_r, i_valid};
    end
  end

  // Stage 1: input register, accumulator read
  logic                    last1_r;
  cplx_t                   even1_r;
  cplx_t                   odd1_r;
  logic       [PAIR_W-1:0] pair1_r;
  frame_tag_t              tag1_r;

  always_ff @(posedge i_clk) begin
    even1_r <= i_even;
    odd1_r  <= i_odd;
    pair1_r <= i_pair;
    last1_r <= i_last;
    tag1_r  <= i_tag;
  end

  // Stage 2: squares
  logic                    last2_r;
  logic       [PAIR_W-1:0] pair2_r;
  frame_tag_t              tag2_r;
  square_t                 even_re2_r;
  square_t                 even_im2_r;
  square_t                 odd_re2_r;
  square_t                 odd_im2_r;

  always_ff @(posedge i_clk) begin
    even_re2_r <= even1_r.re * even1_r.re;
    even_im2_r <= even1_r.im * even1_r.im;
    odd_re2_r <= odd1_r.re * odd1_r.re;
    odd_im2_r <= odd1_r.im * odd1_r.im;
    pair2_r <= pair1_r;
    last2_r <= last1_r;
    tag2_r <= tag1_r;
  end

  // Stage 3: cell powers, old sums registered
  logic       [2*POWER_W-1:0] sums_read;
  logic                       last3_r;
  logic       [   PAIR_W-1:0] pair3_r;
  frame_tag_t                 tag3_r;
  logic       [  POWER_W-1:0] even3_r;
  logic       [  POWER_W-1:0] odd3_r;
  logic       [2*POWER_W-1:0] old3_r;

  always_ff @(posedge i_clk) begin
    even3_r <= POWER_W'(even_re2_r) + POWER_W'(even_im2_r);
    odd3_r  <= POWER_W'(odd_re2_r) + POWER_W'(odd_im2_r);
    old3_r  <= sums_read;
    pair3_r <= pair2_r;
    last3_r <= last2_r;
    tag3_r  <= tag2_r;
  end

  // Stage 4: accumulate, write back
  logic                     last4_r;
  logic       [ PAIR_W-1:0] pair4_r;
  frame_tag_t               tag4_r;
  logic       [POWER_W-1:0] even4_r;
  logic       [POWER_W-1:0] odd4_r;

  always_ff @(posedge i_clk) begin
    if (tag3_r.first) begin
      even4_r <= even3_r;
      odd4_r  <= odd3_r;
    end else begin
      even4_r <= add_saturate(old3_r[POWER_W-1:0], even3_r);
      odd4_r  <= add_saturate(old3_r[2*POWER_W-1:POWER_W], odd3_r);
    end
    pair4_r <= pair3_r;
    last4_r <= last3_r;
    tag4_r  <= tag3_r;
  end

  jsh_ram_1r1w #(
      .DEPTH(CELL_PAIRS),
      .WIDTH(2 * POWER_W)
  ) u_sums (
      .i_clk  (i_clk),
      .i_we   (valid4_r),
      .i_waddr(pair4_r),
      .i_wdata({odd4_r, even4_r}),
      .i_re   (valid1_r && !tag1_r.first),
      .i_raddr(pair1_r),
      .o_rdata(sums_read)
  );

  assign o_valid = valid4_r && tag4_r.last;
  assign o_pair  = pair4_r;
  assign o_even  = even4_r;
  assign o_odd   = odd4_r;
  assign o_last  = last4_r;
  assign o_tag   = tag4_r;
  assign o_idle  = !(valid1_r || valid2_r || valid3_r || valid4_r);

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

  // A lag is read back only after its write of the block before has landed
  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      valid1_r && valid2_r |-> pair1_r == pair2_r + 1'b1);

  // Any 8-bit block gives a cell at most 3.5e7 per block, so 20 blocks never reach the clamp
  a_no_saturation :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      valid3_r && !tag3_r.first |-> ({1'b0, old3_r[POWER_W-1:0]} + {1'b0, even3_r}) <= {1'b0, {POWER_W{1'b1}}} &&
      ({1'b0, old3_r[2*POWER_W-1:POWER_W]} + {1'b0, odd3_r}) <= {1'b0, {POWER_W{1'b1}}});

  a_frame_ends :
  assert property (@(posedge i_clk) disable iff (!reset_done) valid1_r && last1_r |-> pair1_r == '1);
`endif

endmodule
