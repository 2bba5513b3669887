// Calibration through the whole design: the DAC looped back into the ADC of
// each band with a known extra delay, one run per band at the same time, and
// the committed biases read back against the delay and the carrier phase that
// delay gives each slot
`timescale 1ns / 1ps
module tb_cal_top;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 12_000_000;
  localparam real SAMPLE_RATE = 20.0e6;
  localparam int LATENCY = 3;
  localparam int EXTRA_DELAY = 1;
  localparam int CODE_TOLERANCE = 70;
  localparam int CARRIER_TOLERANCE = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_BANDS-1:0] adc_clk = '0;
  logic [NUM_BANDS-1:0] adc_rst_n = '0;
  logic [NUM_BANDS-1:0] adc_valid = '0;
  logic [NUM_BANDS-1:0][ADC_W-1:0] adc_i = '0;
  logic [NUM_BANDS-1:0][ADC_W-1:0] adc_q = '0;
  logic [NUM_BANDS-1:0][DAC_W-1:0] dac_i;
  logic [NUM_BANDS-1:0][DAC_W-1:0] dac_q;
  logic irq;

  // AXI4-Lite
  jsh_axil_if axil (.clk(clk));

  // The AXI4 master sees a memory that takes everything
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_wlast;
  logic axi_bvalid = 1'b0;
  logic [AXI_ID_W-1:0] axi_bid = '0;
  logic axi_bready;

  always #1.5 clk = !clk;
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_adc_clock
    always #25 adc_clk[band] = !adc_clk[band];
  end

  jsh_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_adc_clk     (adc_clk),
      .i_adc_rst_n   (adc_rst_n),
      .i_adc_valid   (adc_valid),
      .i_adc_i       (adc_i),
      .i_adc_q       (adc_q),
      .o_dac_i       (dac_i),
      .o_dac_q       (dac_q),
      .i_axil_awaddr (axil.awaddr),
      .i_axil_awvalid(axil.awvalid),
      .o_axil_awready(axil.awready),
      .i_axil_wdata  (axil.wdata),
      .i_axil_wstrb  (axil.wstrb),
      .i_axil_wvalid (axil.wvalid),
      .o_axil_wready (axil.wready),
      .o_axil_bresp  (axil.bresp),
      .o_axil_bvalid (axil.bvalid),
      .i_axil_bready (axil.bready),
      .i_axil_araddr (axil.araddr),
      .i_axil_arvalid(axil.arvalid),
      .o_axil_arready(axil.arready),
      .o_axil_rdata  (axil.rdata),
      .o_axil_rresp  (axil.rresp),
      .o_axil_rvalid (axil.rvalid),
      .i_axil_rready (axil.rready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b1),
      .o_axi_wdata   (),
      .o_axi_wstrb   (),
      .o_axi_wlast   (axi_wlast),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b1),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (2'b00),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .o_axi_arid    (),
      .o_axi_araddr  (),
      .o_axi_arlen   (),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .o_axi_arvalid (),
      .i_axi_arready (1'b1),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (),
      .o_irq         (irq)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL: t=%0d %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("cycle watchdog");
      $finish;
    end
  end

  // Register access, every response taken in the cycle it appears
  jsh_axil_driver host = new(axil);

  initial host.hold_ready();

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    @(negedge clk);
    host.write(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("write of %h answered %0d", addr, resp));
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    @(negedge clk);
    host.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  // Loopback: the ADC sample of an edge carries the DAC sample of LATENCY +
  // EXTRA_DELAY edges earlier, quantized to 4 bits with a little dither
  int signed history_i[NUM_BANDS][$];
  int signed history_q[NUM_BANDS][$];

  function automatic logic [ADC_W-1:0] quantize(input int signed value);
    int signed scaled;
    scaled = (value * 4 + $signed($urandom_range(255)) - 128) >>> 8;
    if (scaled > 7) scaled = 7;
    if (scaled < -8) scaled = -8;
    return ADC_W'(scaled);
  endfunction

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_loopback
    always @(posedge adc_clk[band]) begin
      history_i[band].push_front($signed(dac_i[band]));
      history_q[band].push_front($signed(dac_q[band]));
      if (history_i[band].size() > LATENCY + EXTRA_DELAY) begin
        void'(history_i[band].pop_back());
        void'(history_q[band].pop_back());
      end
      adc_valid[band] <= adc_rst_n[band];
      if (history_i[band].size() >= LATENCY + EXTRA_DELAY) begin
        adc_i[band] <= quantize(history_i[band][LATENCY+EXTRA_DELAY-1]);
        adc_q[band] <= quantize(history_q[band][LATENCY+EXTRA_DELAY-1]);
      end
    end
  end

  function automatic logic [31:0] word(input real per_sample);
    real scaled;
    scaled = per_sample * (2.0 ** 32);
    scaled = scaled - (2.0 ** 32) * $floor(scaled / (2.0 ** 32));
    return 32'(longint'($floor(scaled + 0.5)));
  endfunction

  function automatic real spacing_hz(input int band);
    return (band == 0) ? 0.5625e6 : 0.4375e6;
  endfunction

  logic [31:0] base_word[NUM_BANDS];
  logic [31:0] spacing_word[NUM_BANDS];
  logic [31:0] chip_word;

  initial begin
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] irq_status;
    int worst_code;
    int worst_carrier;
    logic runs_idle;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    adc_rst_n = '1;
    repeat (20) @(posedge clk);

    chip_word = word(0.511e6 / SAMPLE_RATE);
    for (int band = 0; band < NUM_BANDS; band++) begin
      base_word[band] = word(spacing_hz(band) / 2.0 / SAMPLE_RATE);
      spacing_word[band] = word(spacing_hz(band) / SAMPLE_RATE);
      reg_write(WIN_INPUT + 16'(band) * INPUT_BAND_STRIDE + REG_IN_CTRL, 32'h7);
      reg_write(WIN_NCO + 16'(band) * NCO_BAND_STRIDE + REG_NCO_BASE, base_word[band]);
      reg_write(WIN_NCO + 16'(band) * NCO_BAND_STRIDE + REG_NCO_SPACING, spacing_word[band]);
      reg_write(WIN_NCO + 16'(band) * NCO_BAND_STRIDE + REG_NCO_CHIP_RATE, chip_word);
      reg_write(WIN_MEAS + 16'(band) * MEAS_BAND_STRIDE + REG_TIC_PERIOD, 32'd20000);
      reg_write(WIN_MEAS + 16'(band) * MEAS_BAND_STRIDE + REG_TIC_BASE_LO, 32'd60000);
      reg_write(WIN_MEAS + 16'(band) * MEAS_BAND_STRIDE + REG_TIC_CTRL, 32'd1);
      reg_write(WIN_CAL + 16'(band) * CAL_BAND_STRIDE + REG_CAL_CHANNELS,
                32'((band * NUM_SLOTS) | (NUM_SLOTS << 8) | (3277 << 16)));
      reg_write(WIN_CAL + 16'(band) * CAL_BAND_STRIDE + REG_CAL_LATENCY, 32'(LATENCY));
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      reg_write(WIN_CAL + REG_CAL_CMD, 32'(1 | (band << 4)));
    end

    // Wait for both runs to end
    do begin
      repeat (20000) @(posedge clk);
      reg_read(WIN_HOST + REG_IRQ_STATUS, irq_status);
      if ($test$plusargs("trace")) begin
        reg_read(WIN_CAL + REG_CAL_STATUS, status);
        $display("t=%0d IRQ_STATUS %h CAL_STATUS %h", cycle, irq_status, status);
      end
      runs_idle = 1'b1;
      for (int band = 0; band < NUM_BANDS; band++) begin
        reg_read(WIN_CAL + 16'(band) * CAL_BAND_STRIDE + REG_CAL_STATUS, status);
        if (status[2:0] != 3'd0) runs_idle = 1'b0;
      end
    end while (!runs_idle);

    worst_code = 0;
    worst_carrier = 0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      reg_read(WIN_CAL + 16'(band) * CAL_BAND_STRIDE + REG_CAL_STATUS, status);
      if (status[7:4] != 4'd1)
        fail($sformatf("band %0d run ended with outcome %0d", band, status[7:4]));
      if (status[29:16] != 14'h3FFF)
        fail($sformatf("band %0d solved mask %h", band, status[29:16]));
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        automatic int signed code_expected;
        automatic int signed carrier_expected;
        automatic int signed code_error;
        automatic int signed carrier_error;
        automatic logic [31:0] slot_word;
        // One sample of extra delay: the code reads one sample late, so the
        // bias is minus one sample in chips, and the carrier minus one sample
        // of the slot's carrier phase
        slot_word = base_word[band] + 32'((slot - 7) * spacing_word[band]);
        code_expected = -int'((longint'(chip_word) * EXTRA_DELAY + 32768) >>> 16);
        carrier_expected = int'($signed(16'((-longint'(slot_word) * EXTRA_DELAY + 32768) >>> 16)));
        reg_read(WIN_NCO + 16'(band) * NCO_BAND_STRIDE + REG_NCO_CODE_BIAS_ACT0 + 16'(4 * slot),
                 value);
        code_error = $signed(value[15:0]) - code_expected;
        reg_read(WIN_NCO + 16'(band) * NCO_BAND_STRIDE + REG_NCO_CARR_BIAS_ACT0 + 16'(4 * slot),
                 value);
        carrier_error = int'($signed(16'(value[15:0] - 16'(carrier_expected))));
        $display(
            "band %0d slot %2d code bias error %5d (2^-16 chip, %.3f ns), carrier bias error %5d (2^-16 cycle)",
            band, slot, code_error, real'(code_error) / 65536.0 / 0.511e6 * 1.0e9, carrier_error);
        if (code_error > worst_code || -code_error > worst_code)
          worst_code = (code_error < 0) ? -code_error : code_error;
        if (carrier_error > worst_carrier || -carrier_error > worst_carrier) begin
          worst_carrier = (carrier_error < 0) ? -carrier_error : carrier_error;
        end
      end
    end
    $display("worst code bias error %0d (%.3f ns), worst carrier bias error %0d", worst_code,
             real'(worst_code) / 65536.0 / 0.511e6 * 1.0e9, worst_carrier);
    if (worst_code > CODE_TOLERANCE) fail("code bias outside the tolerance");
    if (worst_carrier > CARRIER_TOLERANCE) fail("carrier bias outside the tolerance");
    if (errors == 0) $display("PASS: calibration through the design, %0d band(s)", NUM_BANDS);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
