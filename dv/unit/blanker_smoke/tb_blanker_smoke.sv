// Directed smoke test of jsh_blanker: pulses on low noise, release, disable
module tb;
  timeunit 1ps; timeprecision 1ps;

  import jsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1500 clk = ~clk;

  logic                               valid = 1'b0;
  sample_t                            sample = '0;
  sidx_t                              index = '0;
  logic                               commit = 1'b0;
  sidx_t                              commit_at = '0;
  blank_cfg_t                         staged;

  logic                               out_valid;
  sample_t                            out_sample;
  sidx_t                              out_index;
  logic                               out_flag;
  logic                               out_gap;
  logic                               out_break;
  logic                               out_bypass;
  logic       [             2:0][1:0] leave_need;
  logic                               line_enter;
  logic                               enabled;
  logic                               pending_enable;
  logic       [BLANK_MEAN_W-1:0]      level;
  logic       [            31:0]      count;
  logic       [            31:0]      pulses;
  logic       [             3:0]      status;
  logic                               irq;

  jsh_blanker dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (valid),
      .i_sample        (sample),
      .i_index         (index),
      .i_gap           (1'b0),
      .i_break         (1'b0),
      .i_cal_active    (1'b0),
      .i_cal_start     ('0),
      .i_cal_end       ('0),
      .i_commit        (commit),
      .i_commit_at     (commit_at),
      .i_staged        (staged),
      .o_valid         (out_valid),
      .o_sample        (out_sample),
      .o_index         (out_index),
      .o_gap           (out_gap),
      .o_break         (out_break),
      .o_bypass        (out_bypass),
      .o_flag          (out_flag),
      .o_leave_need    (leave_need),
      .o_line_enter    (line_enter),
      .o_enabled       (enabled),
      .o_pending_enable(pending_enable),
      .o_level         (level),
      .o_count         (count),
      .o_pulses        (pulses),
      .o_status        (status),
      .o_irq           (irq)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string message);
    $display("ERROR %0t: %s", $time, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL smoke: watchdog after %0d core cycles", cycle);
      $fatal(1);
    end
  end

  // Output log by index
  bit flag_of[longint];
  sample_t in_of[longint];
  longint out_order[$];
  int irq_pulses = 0;
  bit released_seen = 1'b0;

  always @(posedge clk) begin
    if (irq) irq_pulses++;
    if (status[3]) released_seen = 1'b1;
    if (out_valid) begin
      flag_of[longint'(out_index)] = out_flag;
      out_order.push_back(longint'(out_index));
      if (out_flag && out_sample != '0) fail($sformatf("flagged sample %0d has codes", out_index));
      if (!out_flag && out_sample != in_of[longint'(out_index)])
        fail($sformatf("sample %0d changed on the way", out_index));
    end
  end

  // One sample every six cycles; noise codes -1 and 0 (v = -1, +1), pulses at code 7
  task automatic send(input code_t i, input code_t q);
    @(posedge clk);
    valid  <= 1'b1;
    sample <= '{q: q, i: i};
    in_of[longint'(index)] = '{q: q, i: i};
    @(posedge clk);
    valid <= 1'b0;
    repeat (4) @(posedge clk);
    index <= index + 1'b1;
  endtask

  task automatic noise(input int samples);
    for (int k = 0; k < samples; k++)
      send(code_t'($urandom_range(1) ? 4'hF : 4'h0), code_t'($urandom_range(1) ? 4'hF : 4'h0));
  endtask

  task automatic pulse(input int samples);
    for (int k = 0; k < samples; k++) send(4'd7, 4'd7);
  endtask

  task automatic configure(input bit enable, input int max_length);
    staged.ctrl = BLANK_CTRL_RESET;
    staged.ctrl.enable = enable;
    staged.ctrl.mean_shift = 5'd6;
    staged.post_blank = 10'd20;
    staged.max_length = 16'(max_length);
    staged.mean = 32'h0040_0000;
    @(posedge clk);
    commit <= 1'b1;
    commit_at <= index + 2;
    @(posedge clk);
    commit <= 1'b0;
  endtask

  // The flags of a pulse: every pulse sample, nothing more than P before it
  // and Q plus a window after it
  task automatic check_pulse(input longint first, input int length, input string what);
    longint lo;
    longint hi;
    lo = first;
    hi = first + length - 1;
    for (longint n = first; n < first + length; n++)
      if (!flag_of.exists(n) || !flag_of[n])
        fail($sformatf("%s: pulse sample %0d not flagged", what, n));
    while (flag_of.exists(lo - 1) && flag_of[lo-1]) lo--;
    while (flag_of.exists(hi + 1) && flag_of[hi+1]) hi++;
    if (first - lo > 15) fail($sformatf("%s: %0d flags ahead of the pulse", what, first - lo));
    if (hi - (first + length - 1) < 20 || hi - (first + length - 1) > 20 + 16)
      fail($sformatf("%s: flags end %0d after the pulse", what, hi - (first + length - 1)));
    $display("  %s: flags from %0d to %0d, pulse %0d to %0d", what, lo, hi, first,
             first + length - 1);
  endtask

  initial begin
    longint first;
    int flagged;
    staged = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Disabled at reset: a pulse passes unflagged
    noise(100);
    first = longint'(index);
    pulse(20);
    noise(100);
    foreach (flag_of[n]) if (flag_of[n]) fail($sformatf("flag %0d while disabled", n));
    if (count != 0) fail("count while disabled");

    // Enabled: two short pulses, each flagged with pre- and post-blanking
    configure(1'b1, 4096);
    noise(600);
    first = longint'(index);
    pulse(20);
    noise(300);
    check_pulse(first, 20, "first pulse");
    first = longint'(index);
    pulse(5);
    noise(300);
    check_pulse(first, 5, "second pulse");
    if (pulses != 2) fail($sformatf("%0d detector rises for two pulses", pulses));
    flagged = 0;
    foreach (flag_of[n]) flagged += flag_of[n];
    if (count != 32'(flagged)) fail($sformatf("BLANK_COUNT %0d, %0d flags out", count, flagged));
    if (irq_pulses != 0) fail("release on short pulses");

    // A long pulse with X = 50: the first 50 of its run flagged, then released.
    // The mean follows the pulse while released, so the run ends inside it.
    configure(1'b1, 50);
    noise(600);
    first = longint'(index);
    pulse(300);
    noise(360);
    if (!released_seen || irq_pulses != 1)
      fail($sformatf("release seen %0b, %0d interrupts", released_seen, irq_pulses));
    flagged = 0;
    for (longint n = first - 20; n < first + 400; n++) flagged += flag_of[n];
    if (flagged != 50) fail($sformatf("%0d flags in the released run, X = 50", flagged));
    if (status[3] != 1'b0) fail("still released after the run");

    // Every sample left in order, 32 behind the input
    foreach (out_order[k]) if (k > 0 && out_order[k] != out_order[k-1] + 1) fail("output order");
    if (longint'(index) - out_order[$] != 33)
      fail($sformatf("line holds %0d samples", longint'(index) - out_order[$] - 1));
    $display("  %0d samples out, %0d flagged, %0d rises, level 0x%08x", out_order.size(), count,
             pulses, level);
    if (errors == 0) begin
      $display("PASS smoke");
      $finish;
    end else begin
      $display("FAIL smoke: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
