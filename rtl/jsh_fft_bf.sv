// One radix-2 single-path delay-feedback stage of jsh_fft, with span DELAY
//
// The first DELAY samples of each 2 x DELAY block go into the feedback delay.
// The next DELAY samples meet them in the butterfly: the sum leaves at once and
// the difference goes back into the delay and leaves DELAY cycles later. The
// delay advances on every cycle from a sample's entry to its exit, with or
// without input, so output frames follow input frames at DELAY + 1 cycles
// whatever the gaps. ROT selects the trivial rotation of radix-2^2 in the
// second half of each 4 x DELAY block: 0 none, 1 the forward -j on the later
// input, 2 the inverse +j on the difference.
module jsh_fft_bf #(
    parameter int DATA_W = 16,
    parameter int DELAY = 512,
    parameter bit SCALE = 1'b1,
    parameter int ROT = 0,
    parameter int RAM_MIN = 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    output logic                     o_valid,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic                     o_ovf
);

  localparam int PH_W = $clog2(DELAY) + 2;
  localparam int CNT_W = $clog2(DELAY) + 1;
  localparam int WORD_W = 2 * DATA_W;
  localparam int EXT_W = DATA_W + 2;
  localparam int EXIT_W = (DELAY > 1) ? $clog2(DELAY) : 1;
  localparam logic [EXIT_W-1:0] EXIT_LAST = EXIT_W'(DELAY - 1);
  localparam logic [CNT_W-1:0] RUN_HOLD = CNT_W'(DELAY - 1);
  localparam logic signed [EXT_W-1:0] ONE = EXT_W'(1);

  // Phase in the 4 x DELAY block
  logic [PH_W-1:0] phase_r;
  logic second;
  logic block_end;
  logic rot_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_valid) begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign second = i_valid && phase_r[$clog2(DELAY)];
  assign block_end = second && (phase_r[$clog2(DELAY):0] == {($clog2(DELAY) + 1) {1'b1}});

  assign rot_half = phase_r[$clog2(DELAY)+1];

  // Feedback delay: the word entering at cycle c leaves at cycle c + DELAY
  logic [WORD_W-1:0] fb_in;
  logic [WORD_W-1:0] fb_out;
  logic run;
  logic [CNT_W-1:0] run_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_cnt_r <= '0;
    end else if (i_valid) begin
      run_cnt_r <= RUN_HOLD;
    end else if (run_cnt_r != '0) begin
      run_cnt_r <= run_cnt_r - 1'b1;
    end
  end

  assign run = i_valid || (run_cnt_r != '0);

  if (DELAY >= RAM_MIN) begin : g_ram

    // Entry and pairing registers, a circular buffer of DELAY / 2 - 2 words of
    // two samples, and an output register: a delay of DELAY run cycles. A pair
    // is written and read on every other run cycle, so the macro holds full
    // 4 x DATA_W words.
    localparam int DEPTH = DELAY / 2 - 2;
    localparam int ADDR_W = $clog2(DEPTH);

    logic [WORD_W-1:0] entry_r;
    logic [WORD_W-1:0] hold_r;
    logic [WORD_W-1:0] exit_r;
    logic [2*WORD_W-1:0] pair_rdata;
    logic pair_access;

    // Slot counter: the pointer above its lowest bit, which marks the second
    // sample of a pair
    localparam logic [ADDR_W:0] SLOT_LAST = (ADDR_W + 1)'(2 * DEPTH - 1);

    logic [ADDR_W:0] slot_r;
    logic pair;
    logic [ADDR_W-1:0] ptr;

    always_ff @(posedge i_clk) begin
      if (run) begin
        entry_r <= fb_in;
        hold_r  <= entry_r;
        exit_r  <= pair ? pair_rdata[WORD_W+:WORD_W] : pair_rdata[WORD_W-1:0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_r <= '0;
      end else if (run) begin
        slot_r <= (slot_r == SLOT_LAST) ? '0 : slot_r + 1'b1;
      end
    end

    assign pair = slot_r[0];
    assign ptr = slot_r[ADDR_W:1];
    assign pair_access = i_rst_n && run && pair;

    jsh_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(2 * WORD_W),
        .FLOP_MAX_BITS(0)
    ) u_delay (
        .i_clk  (i_clk),
        .i_we   (pair_access),
        .i_waddr(ptr),
        .i_wdata({entry_r, hold_r}),
        .i_re   (pair_access),
        .i_raddr(ptr),
        .o_rdata(pair_rdata)
    );

    assign fb_out = exit_r;

  end else begin : g_flops

    logic [WORD_W-1:0] line_r[DELAY];

    always_ff @(posedge i_clk) begin
      if (run) begin
        line_r[0] <= fb_in;
        for (int k = 1; k < DELAY; k++) begin
          line_r[k] <= line_r[k-1];
        end
      end
    end

    assign fb_out = line_r[DELAY-1];

  end

  // Butterfly: u is the earlier sample (from the delay), v the later one
  logic signed [DATA_W-1:0] u_re;
  logic signed [DATA_W-1:0] u_im;
  logic signed [EXT_W-1:0] sum_re;
  logic signed [EXT_W-1:0] sum_im;
  logic signed [EXT_W-1:0] dif_re;
  logic signed [EXT_W-1:0] dif_im;

  assign {u_im, u_re} = fb_out;

  always_comb begin
    if ((ROT == 1) && rot_half) begin
      // v replaced by -jv = (v.im, -v.re)
      sum_re = EXT_W'(u_re) + EXT_W'(i_im);
      sum_im = EXT_W'(u_im) - EXT_W'(i_re);
      dif_re = EXT_W'(u_re) - EXT_W'(i_im);
      dif_im = EXT_W'(u_im) + EXT_W'(i_re);
    end else if ((ROT == 2) && rot_half) begin
      // difference replaced by j(u - v) = (v.im - u.im, u.re - v.re)
      sum_re = EXT_W'(u_re) + EXT_W'(i_re);
      sum_im = EXT_W'(u_im) + EXT_W'(i_im);
      dif_re = EXT_W'(i_im) - EXT_W'(u_im);
      dif_im = EXT_W'(u_re) - EXT_W'(i_re);
    end else begin
      sum_re = EXT_W'(u_re) + EXT_W'(i_re);
      sum_im = EXT_W'(u_im) + EXT_W'(i_im);
      dif_re = EXT_W'(u_re) - EXT_W'(i_re);
      dif_im = EXT_W'(u_im) - EXT_W'(i_im);
    end
  end

  // Rounding: (v + 1) >>> 1 when scaled, then wrap to DATA_W
  function automatic logic signed [EXT_W-1:0] scaled(input logic signed [EXT_W-1:0] v);
    if (SCALE) begin
      return (v + ONE) >>> 1;
    end
    return v;
  endfunction

  function automatic logic fits(input logic signed [EXT_W-1:0] v);
    return v[EXT_W-1:DATA_W-1] == {(EXT_W - DATA_W + 1) {v[DATA_W-1]}};
  endfunction

  logic signed [EXT_W-1:0] sum_re_s;
  logic signed [EXT_W-1:0] sum_im_s;
  logic signed [EXT_W-1:0] dif_re_s;
  logic signed [EXT_W-1:0] dif_im_s;

  assign sum_re_s = scaled(sum_re);
  assign sum_im_s = scaled(sum_im);
  assign dif_re_s = scaled(dif_re);
  assign dif_im_s = scaled(dif_im);

  // The difference enters the delay in the second half, the sample itself in
  // the first half (and anything while idle)
  assign fb_in = second ? {dif_im_s[DATA_W-1:0], dif_re_s[DATA_W-1:0]} : {i_im, i_re};

  // Differences leave for DELAY cycles after the end of each block, counted
  // by their position in the block
  logic exiting_r;
  logic [EXIT_W-1:0] exit_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exiting_r <= 1'b0;
    end else if (block_end) begin
      exiting_r <= 1'b1;
    end else if (exit_pos_r == EXIT_LAST) begin
      exiting_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_end) begin
      exit_pos_r <= '0;
    end else if (exiting_r) begin
      exit_pos_r <= exit_pos_r + 1'b1;
    end
  end

  // Registered output: the sum in the second half, else a leaving difference
  logic valid_r;
  logic signed [DATA_W-1:0] re_r;
  logic signed [DATA_W-1:0] im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= second || exiting_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (second) begin
      re_r <= sum_re_s[DATA_W-1:0];
      im_r <= sum_im_s[DATA_W-1:0];
    end else begin
      re_r <= u_re;
      im_r <= u_im;
    end
  end

  assign o_valid = valid_r;
  assign o_re = re_r;
  assign o_im = im_r;
  assign o_ovf = second && !(fits(sum_re_s) && fits(sum_im_s) && fits(dif_re_s) && fits(dif_im_s));

  // Parameter checks
  if ((DELAY < 1) || (DELAY != (1 << $clog2(DELAY)))) begin : g_bad_delay
    $error("jsh_fft_bf needs a power-of-two delay");
  end
  if ((RAM_MIN < 8) || (ROT < 0) || (ROT > 2)) begin : g_bad_param
    $error("jsh_fft_bf needs RAM_MIN of at least 8 and ROT of 0 to 2");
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

  // The delay runs exactly from a sample's entry until DELAY - 1 cycles after
  // the last one, and stands still otherwise
  int unsigned idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= DELAY;
    end else if (i_valid) begin
      idle_r <= 1;
    end else if (idle_r < DELAY) begin
      idle_r <= idle_r + 1;
    end
  end

  a_run_tail :
  assert property (@(posedge i_clk) disable iff (!reset_done) run == (i_valid || (idle_r < DELAY)));

  // Exits never overlap the sums of a frame
  a_exit_alone :
  assert property (@(posedge i_clk) disable iff (!reset_done) !(second && exiting_r));
`endif

endmodule
