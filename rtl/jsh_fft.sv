// 1,024-point radix-2^2 single-path delay-feedback FFT, one complex sample per
// cycle (Acquisition chapter, FFT pipeline)
//
// INVERSE = 0: forward, decimation in frequency, natural order in, bit-reversed
// order out. INVERSE = 1: inverse (conjugate kernel), decimation in time,
// bit-reversed order in, natural order out. Ten radix-2 stages with a twiddle
// pass after stages 1, 3, 5 and 7. Output position j of a frame leaves exactly
// LATENCY cycles after input position j entered.
module jsh_fft #(
    parameter bit INVERSE = 1'b0,
    parameter int DATA_W = 16,
    parameter logic [9:0] SCALE = 10'h3FF
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    output logic                     o_valid,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic [9:0]               o_index,
    output logic                     o_last
);

  import jsh_acq_pkg::FFT_N;
  import jsh_acq_pkg::FFT_LOG2;

  localparam int STAGES = FFT_LOG2;
  localparam int TWIDDLES = STAGES / 2 - 1;
  localparam int BF_LATENCY = (FFT_N - 1) + STAGES;
  localparam int TW_LATENCY = 4;
  localparam int LATENCY = 1 + BF_LATENCY + TWIDDLES * TW_LATENCY;

  // Delays of 32 and more sit in register-file macros
  localparam int RAM_MIN = 32;

  // Input register
  logic in_valid_r;
  logic signed [DATA_W-1:0] in_re_r;
  logic signed [DATA_W-1:0] in_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_re_r <= i_re;
    in_im_r <= i_im;
  end

  // Stage chain: stage s takes link s and gives bf s, a twiddle pass after an
  // odd stage turns bf s into link s + 1
  logic link_valid[STAGES+1];
  logic signed [DATA_W-1:0] link_re[STAGES+1];
  logic signed [DATA_W-1:0] link_im[STAGES+1];
  logic bf_valid[STAGES];
  logic signed [DATA_W-1:0] bf_re[STAGES];
  logic signed [DATA_W-1:0] bf_im[STAGES];
  logic [STAGES-1:0] bf_ovf;
  logic [TWIDDLES-1:0] tw_ovf;

  assign link_valid[0] = in_valid_r;
  assign link_re[0] = in_re_r;
  assign link_im[0] = in_im_r;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    // Forward spans 512 down to 1 with -j at odd stages, inverse 1 up to 512
    // with +j at even stages
    localparam int DELAY = INVERSE ? (1 << s) : (FFT_N >> (s + 1));
    localparam int ROT = INVERSE ? ((s % 2 == 0) ? 2 : 0) : ((s % 2 == 1) ? 1 : 0);

    jsh_fft_bf #(
        .DATA_W (DATA_W),
        .DELAY  (DELAY),
        .SCALE  (SCALE[s]),
        .ROT    (ROT),
        .RAM_MIN(RAM_MIN)
    ) u_bf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(link_valid[s]),
        .i_re   (link_re[s]),
        .i_im   (link_im[s]),
        .o_valid(bf_valid[s]),
        .o_re   (bf_re[s]),
        .o_im   (bf_im[s]),
        .o_ovf  (bf_ovf[s])
    );

    if ((s % 2 == 1) && (s < STAGES - 1)) begin : g_twiddle
      // Forward passes 0 to 3 in order, inverse 3 down to 0
      localparam int PASS = INVERSE ? (TWIDDLES - 1 - s / 2) : (s / 2);

      jsh_fft_twiddle #(
          .INVERSE(INVERSE),
          .DATA_W (DATA_W),
          .PASS   (PASS)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(bf_valid[s]),
          .i_re   (bf_re[s]),
          .i_im   (bf_im[s]),
          .o_valid(link_valid[s+1]),
          .o_re   (link_re[s+1]),
          .o_im   (link_im[s+1]),
          .o_ovf  (tw_ovf[s/2])
      );
    end else begin : g_direct
      assign link_valid[s+1] = bf_valid[s];
      assign link_re[s+1] = bf_re[s];
      assign link_im[s+1] = bf_im[s];
    end
  end

  // Output position and its natural index
  logic [FFT_LOG2-1:0] out_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r <= '0;
    end else if (link_valid[STAGES]) begin
      out_pos_r <= out_pos_r + 1'b1;
    end
  end

  assign o_valid = link_valid[STAGES];
  assign o_re = link_re[STAGES];
  assign o_im = link_im[STAGES];
  assign o_last = link_valid[STAGES] && (out_pos_r == '1);

  if (INVERSE) begin : g_natural
    assign o_index = out_pos_r;
  end else begin : g_bitrev
    for (genvar b = 0; b < FFT_LOG2; b++) begin : g_bit
      assign o_index[b] = out_pos_r[FFT_LOG2-1-b];
    end
  end

  // Parameter checks
  if ((DATA_W < 4) || (DATA_W > 24)) begin : g_bad_width
    $error("jsh_fft takes DATA_W from 4 to 24");
  end
  if ((FFT_N != 1024) || (LATENCY != 1050)) begin : g_bad_size
    $error("jsh_fft is built for 1,024 points and a latency of 1,050 cycles");
  end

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

  // Frame contiguity: a frame is 1,024 valid cycles in a row
  logic [FFT_LOG2-1:0] in_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pos_r <= '0;
    end else if (i_valid) begin
      in_pos_r <= in_pos_r + 1'b1;
    end
  end

  // (the reset is sampled too, since a one-cycle reset has already ended when
  // disable iff looks at it)
  a_in_frame :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    (i_rst_n && (in_pos_r != '0)) |-> i_valid);

  // No butterfly or twiddle result of a valid sample leaves DATA_W bits
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!reset_done) (bf_ovf == '0) && (tw_ovf == '0))
  else $error("a_no_overflow: a butterfly (%b) or twiddle (%b) result left %0d bits", bf_ovf, tw_ovf,
              DATA_W);

  // Output framing: contiguous frames, ending at position 1,023, at the fixed
  // latency after the input
  a_out_frame :
  assert property (@(posedge i_clk) disable iff (!reset_done) (out_pos_r != '0) |-> o_valid);

  a_out_last :
  assert property (@(posedge i_clk) disable iff (!reset_done) o_last |-> o_valid && (out_pos_r == '1));

  // Each output frame starts LATENCY cycles after its input frame started
  longint unsigned cycle_r;
  longint unsigned in_start_q[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      in_start_q.delete();
    end else begin
      cycle_r <= cycle_r + 1;
      if (i_valid && (in_pos_r == '0)) begin
        in_start_q.push_back(cycle_r);
      end
      if (o_valid && (out_pos_r == '0)) begin
        a_latency :
        assert ((in_start_q.size() != 0) && (cycle_r == in_start_q[0] + 64'(LATENCY)));
        if (in_start_q.size() != 0) begin
          void'(in_start_q.pop_front());
        end
      end
    end
  end

  // Nothing leaves before its input: no output is due while no frame is in flight
  a_out_due :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    (o_valid && (out_pos_r == '0)) |-> (in_start_q.size() != 0));
`endif

endmodule
