// Symbol-sync switch of the meander unit held by the loop window across the epoch wrap
module tb_switch_wrap;
  import jsh_pkg::*;

  localparam int CH_BITS = $clog2(NUM_CHANNELS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic sym_valid = 1'b0;
  sym_switch_t sym = '0;
  logic [NUM_BANDS-1:0] cal_active = '0;
  sidx_t cal_start[NUM_BANDS];
  sidx_t cal_end[NUM_BANDS];
  logic [3:0] cal_epoch0[NUM_BANDS];
  logic take = 1'b0;
  logic [CH_BITS-1:0] ch = '0;
  logic [CH_BITS-1:0] event_ch = '0;
  gen_t gen = '0;
  logic [EPOCH_W-1:0] epoch = '0;
  logic release_window = 1'b0;
  logic hit;
  logic drop;
  logic [3:0] coh;
  logic sync;
  logic coast;
  logic [3:0] epoch0;

  initial begin
    foreach (cal_start[b]) begin
      cal_start[b] = '0;
      cal_end[b] = '0;
      cal_epoch0[b] = '0;
    end
  end

  // The event's channel loads at the take, as in the loop processor
  always @(posedge clk) if (take) event_ch <= ch;

  jsh_loop_window dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_sym_valid    (sym_valid),
      .i_sym          (sym),
      .i_cal_active   (cal_active),
      .i_cal_start    (cal_start),
      .i_cal_end      (cal_end),
      .i_cal_epoch0   (cal_epoch0),
      .i_take         (take),
      .i_take_ch      (ch),
      .i_ch           (event_ch),
      .i_gen          (gen),
      .i_epoch        (epoch),
      .i_band         ('0),
      .i_sample       ('0),
      .i_prev_sample  ('0),
      .i_hold_sync    (1'b0),
      .i_release      (release_window),
      .i_release_defer(1'b0),
      .i_rearm        (1'b0),
      .i_rearm_coh    ('0),
      .o_hit          (hit),
      .o_defer        (),
      .o_drop         (drop),
      .o_coh          (coh),
      .o_sync         (sync),
      .o_coast        (coast),
      .o_cal_epoch0   (epoch0)
  );

  int errors = 0;
  int checks = 0;

  task automatic send_switch(int channel, logic [EPOCH_W-1:0] switch_epoch, bit sync_flag);
    @(negedge clk);
    sym_valid = 1'b1;
    sym = '0;
    sym.ch = ch_t'(channel);
    sym.gen = gen_t'(1);
    sym.epoch = switch_epoch;
    sym.coh_ms = sync_flag ? 4'd10 : 4'd1;
    sym.sync = sync_flag;
    @(negedge clk);
    sym_valid = 1'b0;
  endtask

  // One dump of the channel: hit and drop as the loop chapter gives them
  task automatic dump(int channel, logic [EPOCH_W-1:0] dump_epoch, bit want_hit, bit want_drop);
    @(negedge clk);
    ch = CH_BITS'(channel);
    gen = gen_t'(1);
    epoch = dump_epoch;
    take = 1'b1;
    @(negedge clk);
    take = 1'b0;
    checks++;
    if (hit !== want_hit || drop !== want_drop) begin
      errors++;
      $display("ERROR: ch %0d epoch %0d switch epoch %0d: hit %0b drop %0b, expected %0b %0b",
               channel, dump_epoch, sym.epoch, hit, drop, want_hit, want_drop);
    end
    if (hit || drop) begin
      release_window = 1'b1;
      @(negedge clk);
      release_window = 1'b0;
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Sync switch past the wrap, sent at 2^32 - 4: kept up to epoch 1
    send_switch(2, 32'd1, 1'b1);
    for (longint k = 32'hFFFF_FFFD; k <= 32'hFFFF_FFFF; k++) dump(2, 32'(k), 1'b0, 1'b0);
    dump(2, 32'd0, 1'b0, 1'b0);
    dump(2, 32'd1, 1'b1, 1'b0);
    if (coh !== 4'd10 || sync !== 1'b1) begin
      errors++;
      $display("ERROR: switch applied with coh %0d sync %0b", coh, sync);
    end

    // Return switch two epochs ahead, also across the wrap
    send_switch(3, 32'd0, 1'b0);
    dump(3, 32'hFFFF_FFFF, 1'b0, 1'b0);
    dump(3, 32'd0, 1'b1, 1'b0);

    // Switches behind the dump are dropped, on both sides of the wrap
    send_switch(4, 32'hFFFF_FFF0, 1'b1);
    dump(4, 32'd3, 1'b0, 1'b1);
    send_switch(5, 32'd1242, 1'b1);
    dump(5, 32'd1241, 1'b0, 1'b0);
    dump(5, 32'd1243, 1'b0, 1'b1);

    $display("switch_wrap: %0d dumps checked", checks);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
