// Directed smoke test of the blanker inside the sample input: registers,
// refusals, flags at the tap and in the ring
module tb;
  timeunit 1ps; timeprecision 1ps;

  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int ADDR_W = $clog2(RING_WORDS);
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int PULSE_EVERY = 700;
  localparam int PULSE_LENGTH = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adc_clk = 1'b0;
  logic adc_rst_n = 1'b0;
  always #1500 clk = ~clk;
  always #25000 adc_clk = ~adc_clk;

  logic             adc_valid = 1'b0;
  logic [ADC_W-1:0] adc_i = '0;
  logic [ADC_W-1:0] adc_q = '0;
  jsh_reg_if reg_bus (.clk(clk));
  logic       [NUM_LANES-1:0]                       rd_valid = '0;
  logic       [NUM_LANES-1:0][          ADDR_W-1:0] rd_addr = '0;
  logic       [NUM_LANES-1:0]                       rd_ready;
  logic       [NUM_LANES-1:0]                       rd_data_valid;
  logic       [NUM_LANES-1:0][     RING_WORD_W-1:0] rd_data;
  logic       [NUM_LANES-1:0][SAMPLES_PER_WORD-1:0] rd_flags;
  block_t                                           writer_block;
  sidx_t                                            sample_index;
  logic                                             tap_valid;
  sample_t                                          tap_sample;
  sidx_t                                            tap_index;
  logic                                             tap_flag;
  logic                                             blank_irq;

  jsh_sample_in #(
      .BAND(0)
  ) dut (
      .i_adc_clk      (adc_clk),
      .i_adc_rst_n    (adc_rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cal_marker   (1'b0),
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_bus.req),
      .o_reg_rsp      (reg_bus.rsp),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_ready     (rd_ready),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .o_rd_flags     (rd_flags),
      .o_writer_block (writer_block),
      .o_sample_index (sample_index),
      .o_timebase_gen (),
      .o_input_lost   (),
      .o_timebase_irq (),
      .o_adc_in_reset (),
      .o_tap_valid    (tap_valid),
      .o_tap_sample   (tap_sample),
      .o_tap_index    (tap_index),
      .o_tap_flag     (tap_flag),
      .o_marker_valid (),
      .o_marker_index (),
      .i_cal_active   (1'b0),
      .i_cal_start    ('0),
      .i_cal_end      ('1),
      .o_notch_irq    (),
      .o_tap_notched  (),
      .o_blank_irq    (blank_irq)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL sample_in_blank: watchdog after %0d core cycles", cycle);
      $fatal(1);
    end
  end

  // ADC: 4-bit two's complement noise of codes -2 to 1, full-scale pulses
  bit adc_enable = 1'b0;
  longint adc_n = 0;

  function automatic bit in_pulse(input longint n);
    return (n % PULSE_EVERY) >= (PULSE_EVERY - PULSE_LENGTH);
  endfunction

  always @(posedge adc_clk) begin
    if (adc_enable && adc_rst_n) begin
      adc_valid <= 1'b1;
      adc_i <= in_pulse(adc_n) ? ADC_W'(7) : ADC_W'(4'($signed($urandom_range(3)) - 2));
      adc_q <= in_pulse(adc_n) ? ADC_W'(7) : ADC_W'(4'($signed($urandom_range(3)) - 2));
      adc_n++;
    end else begin
      adc_valid <= 1'b0;
    end
  end

  // Tap log
  bit flag_log[longint];
  longint taps = 0;
  int irq_pulses = 0;

  always @(posedge clk) begin
    if (blank_irq) irq_pulses++;
    if (tap_valid) begin
      flag_log[longint'(tap_index)] = tap_flag;
      taps++;
      if (tap_flag && tap_sample != '0) fail($sformatf("flagged tap %0d has codes", tap_index));
    end
  end

  // Register access
  jsh_reg_driver bus = new(reg_bus, WIN_INPUT);

  task automatic reg_access(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                            output reg_rsp_t rsp);
    bus.access(write, REG_ADDR_W'(offset), wdata, rsp);
    if (!rsp.valid) fail($sformatf("no response at offset 0x%02x", offset));
  endtask

  task automatic reg_write(input logic [7:0] offset, input logic [31:0] wdata,
                           input cmd_result_e expected = CMD_OK);
    reg_rsp_t rsp;
    reg_access(1'b1, offset, wdata, rsp);
    if (rsp.error) fail($sformatf("write to 0x%02x in error", offset));
    if (rsp.refused != (expected != CMD_OK) || (rsp.refused && rsp.rdata != 32'(expected)))
      fail($sformatf(
           "write to 0x%02x: refused %0b code %0d, expected %s",
           offset,
           rsp.refused,
           rsp.rdata,
           expected.name()
           ));
  endtask

  task automatic reg_expect(input logic [7:0] offset, input logic [31:0] expected,
                            input string what);
    reg_rsp_t rsp;
    reg_access(1'b0, offset, '0, rsp);
    if (rsp.error) fail($sformatf("read of %s returned an error", what));
    if (rsp.rdata !== expected)
      fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, rsp.rdata, expected));
  endtask

  task automatic commit(input cmd_result_e expected);
    reg_write(REG_NOTCH_AT_HI[7:0], 32'h0);
    reg_write(REG_NOTCH_AT_LO[7:0], 32'(sample_index) + 32'd50);
    reg_write(REG_NOTCH_COMMIT[7:0], 32'h1, expected);
  endtask

  // Ring word of sample n through lane 0
  task automatic read_flags(input longint n, output logic [SAMPLES_PER_WORD-1:0] flags);
    @(posedge clk);
    rd_valid[0] <= 1'b1;
    rd_addr[0]  <= ADDR_W'(n / SAMPLES_PER_WORD);
    do @(posedge clk); while (!rd_ready[0]);
    rd_valid[0] <= 1'b0;
    do @(posedge clk); while (!rd_data_valid[0]);
    flags = rd_flags[0];
  endtask

  initial begin
    longint flagged;
    int pulses_seen;
    longint committed_at;
    longint ring_word;
    logic [SAMPLES_PER_WORD-1:0] flags;
    repeat (4) @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    // Reset values and clamps
    reg_expect(REG_BLANK_CTRL[7:0], 32'h3010_0F40, "BLANK_CTRL reset");
    reg_expect(REG_BLANK_POST[7:0], 32'd32, "BLANK_POST reset");
    reg_expect(REG_BLANK_MAXLEN[7:0], 32'd4096, "BLANK_MAXLEN reset");
    reg_expect(REG_BLANK_MEAN[7:0], 32'h0200_0000, "BLANK_MEAN reset");
    reg_expect(REG_BLANK_COUNT[7:0], 32'h0, "BLANK_COUNT reset");
    reg_expect(REG_BLANK_PULSES[7:0], 32'h0, "BLANK_PULSES reset");
    reg_expect(REG_BLANK_STATUS[7:0], 32'h0, "BLANK_STATUS reset");
    reg_write(REG_BLANK_CTRL[7:0], 32'hFFFF_FFFF);
    reg_expect(REG_BLANK_CTRL[7:0], 32'hFF10_1F51, "BLANK_CTRL clamps above");
    reg_write(REG_BLANK_CTRL[7:0], 32'h0);
    reg_expect(REG_BLANK_CTRL[7:0], 32'h0004_0020, "BLANK_CTRL clamps below");
    reg_write(REG_BLANK_MAXLEN[7:0], 32'h0);
    reg_expect(REG_BLANK_MAXLEN[7:0], 32'h1, "BLANK_MAXLEN of zero");
    reg_write(REG_BLANK_POST[7:0], 32'hFFFF_FFFF);
    reg_expect(REG_BLANK_POST[7:0], 32'h3FF, "BLANK_POST field");
    reg_write(REG_BLANK_LEVEL[7:0], 32'h1234);
    reg_expect(REG_BLANK_LEVEL[7:0], 32'h0200_0000, "BLANK_LEVEL ignores writes");

    // 1-bit refusals in both orders
    reg_write(REG_BLANK_CTRL[7:0], 32'h2808_0F41);
    reg_write(REG_IN_CTRL[7:0], 32'h0, CMD_CONFIG_REJECTED);
    reg_expect(REG_IN_CTRL[7:0], 32'h1, "IN_CTRL after a refused 1-bit write");
    reg_write(REG_BLANK_CTRL[7:0], 32'h2808_0F40);
    reg_write(REG_IN_CTRL[7:0], 32'h0);
    reg_write(REG_BLANK_CTRL[7:0], 32'h2808_0F41);
    commit(CMD_CONFIG_REJECTED);
    reg_expect(REG_NOTCH_STATUS[7:0], 32'h0, "no commit pending after a 1-bit refusal");

    // Enabled at 4 bits: L 4, P 15, A 8, R 40, Q 20, X 4096, m0 10.0
    reg_write(REG_IN_CTRL[7:0], 32'h7);
    reg_write(REG_BLANK_POST[7:0], 32'd20);
    reg_write(REG_BLANK_MAXLEN[7:0], 32'd4096);
    reg_write(REG_BLANK_MEAN[7:0], 32'h0280_0000);
    adc_enable = 1'b1;
    repeat (2000) @(posedge clk);
    committed_at = longint'(sample_index) + 50;
    commit(CMD_OK);
    reg_write(REG_IN_CTRL[7:0], 32'h0, CMD_CONFIG_REJECTED);
    while (taps < 8000) @(posedge clk);
    reg_write(REG_IN_CTRL[7:0], 32'h0, CMD_CONFIG_REJECTED);
    reg_expect(REG_BLANK_STATUS[7:0], 32'h1, "BLANK_STATUS enabled");

    // Every pulse after the commit is flagged, and the counters agree with the tap
    adc_enable = 1'b0;
    repeat (600) @(posedge clk);
    flagged = 0;
    pulses_seen = 0;
    foreach (flag_log[n]) begin
      flagged += flag_log[n];
      if (n >= committed_at + PULSE_LENGTH && in_pulse(n)) begin
        if (!flag_log[n]) fail($sformatf("pulse sample %0d not flagged", n));
        if ((n % PULSE_EVERY) == PULSE_EVERY - PULSE_LENGTH) pulses_seen++;
      end
    end
    reg_expect(REG_BLANK_COUNT[7:0], 32'(flagged), "BLANK_COUNT against the tap");
    reg_expect(REG_BLANK_PULSES[7:0], 32'(pulses_seen), "BLANK_PULSES against the pulses");
    if (flagged < pulses_seen * PULSE_LENGTH || flagged > pulses_seen * (PULSE_LENGTH + 15 + 20 + 16))
      fail($sformatf("%0d flags for %0d pulses", flagged, pulses_seen));
    if (irq_pulses != 0) fail("release on short pulses");

    // Ring flags of the word where the last pulse's flags start
    ring_word = taps - 1;
    while (!flag_log[ring_word]) ring_word--;
    while (flag_log[ring_word-1]) ring_word--;
    ring_word -= ring_word % SAMPLES_PER_WORD;
    read_flags(ring_word, flags);
    for (int j = 0; j < SAMPLES_PER_WORD; j++)
    if (flags[j] != flag_log[ring_word+j])
      fail($sformatf("ring flag of sample %0d", ring_word + j));
    if (flags == '0 || flags == '1) fail("the ring word holds no flag edge");
    $display("  %0d taps, %0d flagged, %0d pulses", taps, flagged, pulses_seen);

    if (errors == 0) begin
      $display("PASS sample_in_blank");
      $finish;
    end else begin
      $display("FAIL sample_in_blank: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
