// String epoch records of the record former: layout, order after a dump
// record, drops and sequence numbers
module tb_string_record;
  import jsh_pkg::*;

  localparam int ROOM_W = 10;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic writer_enable = 1'b1;
  logic dump_enable = 1'b0;
  logic status_enable = 1'b0;
  logic [NUM_BANDS-1:0] tic_pass = '0;
  logic [NUM_BANDS-1:0][TIC_NUM_W-1:0] tic_pass_num = '0;
  sidx_t [NUM_BANDS-1:0] tic_pass_sample = '0;
  logic [NUM_BANDS-1:0] slot_free;
  sidx_t [NUM_BANDS-1:0] sample_index = '0;
  logic [NUM_BANDS-1:0][GEN_W-1:0] timebase_gen;
  logic cev_valid = 1'b0;
  chain_event_t cev = '0;
  logic cev_ready;
  logic released_valid;
  ch_t released_ch;
  bias_req_t bias_req;
  logic [ROOM_W-1:0] room = ROOM_W'(512);
  logic writer_stopped = 1'b0;
  logic push;
  logic [REC_W-1:0] push_data;
  logic push_end;
  logic [3:0] push_len;
  logic emitting;
  logic drop;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_gen
    assign timebase_gen[band] = GEN_W'(8'h30 + band);
  end

  jsh_rec_former #(
      .ROOM_W(ROOM_W)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_writer_enable  (writer_enable),
      .i_dump_enable    (dump_enable),
      .i_status_enable  (status_enable),
      .i_tic_pass       (tic_pass),
      .i_tic_pass_num   (tic_pass_num),
      .i_tic_pass_sample(tic_pass_sample),
      .i_tic_notched    ('0),
      .o_slot_free      (slot_free),
      .i_sample_index   (sample_index),
      .i_timebase_gen   (timebase_gen),
      .i_blanked        ('0),
      .i_blank_steps    ('0),
      .i_cev_valid      (cev_valid),
      .i_cev            (cev),
      .o_cev_ready      (cev_ready),
      .o_released_valid (released_valid),
      .o_released_ch    (released_ch),
      .o_bias_req       (bias_req),
      .i_bias_rsp       ('0),
      .i_room           (room),
      .i_writer_stopped (writer_stopped),
      .o_push           (push),
      .o_push_data      (push_data),
      .o_push_end       (push_end),
      .o_push_len       (push_len),
      .o_emitting       (emitting),
      .o_drop           (drop)
  );

  int errors = 0;
  int drops = 0;
  logic [REC_W-1:0] words[$];

  function automatic void fail(input string message);
    errors++;
    $display("ERROR: %s", message);
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  always @(posedge clk) begin
    if (rst_n && push) words.push_back(push_data);
    if (rst_n && drop) drops++;
  end

  task automatic send(input chain_event_t event_in);
    @(negedge clk);
    cev = event_in;
    cev_valid = 1'b1;
    do @(posedge clk); while (!cev_ready);
    @(negedge clk);
    cev_valid = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  function automatic chain_event_t string_dump(int ch, int gen, int band, longint sample, bit lock,
                                               bit polarity);
    chain_event_t event_out = '0;
    event_out.ev.kind = EV_DUMP;
    event_out.ev.ch = ch_t'(ch);
    event_out.ev.gen = gen_t'(gen);
    event_out.ev.band = BAND_W'(band);
    event_out.ev.sample = sidx_t'(sample);
    event_out.ev.epoch = 32'd7040;
    event_out.loop.coasted = 1'b1;
    event_out.mtm.string_epoch = 1'b1;
    event_out.mtm.string_lock = lock;
    event_out.mtm.polarity = polarity;
    event_out.mtm.symbol_sync = 1'b1;
    return event_out;
  endfunction

  task automatic check_string(input logic [REC_W-1:0] header, input logic [REC_W-1:0] word1,
                              input chain_event_t event_in, input int seq);
    rec_hdr_t hdr = rec_hdr_t'(header);
    logic [3:0] flags = '0;
    logic [REC_W-1:0] want;
    flags[REC_FLAG_BAND] = event_in.ev.band;
    if (hdr.rtype != REC_STRING || hdr.ch != 8'(event_in.ev.ch) || hdr.len != 4'(REC_STRING_WORDS)
        || hdr.flags != flags || hdr.seq != 32'(seq) ||
        hdr.tbgen != timebase_gen[int'(event_in.ev.band) % NUM_BANDS])
      fail($sformatf("string record header %h", header));
    want = {
      event_in.ev.gen, 6'd0, event_in.mtm.string_lock, event_in.mtm.polarity, event_in.ev.sample
    };
    if (word1 !== want) fail($sformatf("string record word 1 %h, expected %h", word1, want));
  endtask

  initial begin : main
    chain_event_t event_in;
    automatic int band1 = (NUM_BANDS > 1) ? 1 : 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // String record alone
    event_in = string_dump(5, 17, band1, 48'h1234_5678_9ABC, 1'b0, 1'b1);
    send(event_in);
    if (words.size() != 2) fail($sformatf("%0d words for a string record alone", words.size()));
    else check_string(words[0], words[1], event_in, 0);
    words.delete();

    // After the dump record of the same dump
    dump_enable = 1'b1;
    event_in = string_dump(9, 3, 0, 48'h0000_0042_0000, 1'b1, 1'b0);
    send(event_in);
    if (words.size() != 10)
      fail($sformatf("%0d words for a dump and a string record", words.size()));
    else begin
      automatic rec_hdr_t first = rec_hdr_t'(words[0]);
      if (first.rtype != REC_DUMP || first.seq != 32'd1 || !first.flags[REC_FLAG_COASTED])
        fail($sformatf("first record %h is not the coasted dump record", words[0]));
      check_string(words[8], words[9], event_in, 2);
    end
    words.delete();

    // A dump without a mark makes only its dump record
    event_in.mtm.string_epoch = 1'b0;
    send(event_in);
    if (words.size() != 8) fail($sformatf("%0d words for a plain dump", words.size()));
    words.delete();

    // No room for the dump record: both are dropped and counted
    room = ROOM_W'(1);
    event_in = string_dump(2, 8, 0, 48'h0000_0000_5000, 1'b1, 1'b1);
    send(event_in);
    if (words.size() != 0 || drops != 2)
      fail($sformatf("%0d words and %0d drops without room", words.size(), drops));

    // Room for the string record only
    room = ROOM_W'(2);
    send(event_in);
    if (words.size() != 2 || drops != 3)
      fail($sformatf("%0d words and %0d drops with room 2", words.size(), drops));
    else check_string(words[0], words[1], event_in, 7);
    words.delete();

    // Writer disabled: no record
    room = ROOM_W'(512);
    writer_enable = 1'b0;
    send(event_in);
    if (words.size() != 0 || drops != 3) fail("record formed with the writer disabled");

    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "string record");
    end
    $finish;
  end

endmodule
