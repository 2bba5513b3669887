// Gate-level reset test: the synthesized netlist starts with every register
// at x, and each control output must be known from late in the reset on
module tb_reset_x;
  import jsh_pkg::*;

  localparam int RESET_CYCLES = 120;
  localparam int ADC_RESET_CYCLES = 60;
  localparam int KNOWN_FROM = RESET_CYCLES - 8;
  localparam int AFTER_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_BANDS-1:0] adc_clk = '0;
  logic [NUM_BANDS-1:0] adc_rst_n = '0;

  always #1.5ns clk = !clk;
  always #12.5ns adc_clk = ~adc_clk;

  // Outputs
  logic [NUM_BANDS-1:0][DAC_W-1:0] dac_i;
  logic [NUM_BANDS-1:0][DAC_W-1:0] dac_q;
  logic axil_awready;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_arready;
  logic [REG_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_DATA_W/8-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_rready;
  logic irq;

  // Inputs idle: no requests, no responses, no samples
  jsh_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_adc_clk     (adc_clk),
      .i_adc_rst_n   (adc_rst_n),
      .i_adc_valid   ('0),
      .i_adc_i       ('0),
      .i_adc_q       ('0),
      .o_dac_i       (dac_i),
      .o_dac_q       (dac_q),
      .i_axil_awaddr ('0),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (axil_wready),
      .o_axil_bresp  (axil_bresp),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (1'b1),
      .i_axil_araddr ('0),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (1'b1),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b0),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b0),
      .i_axi_bid     ('0),
      .i_axi_bresp   ('0),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (axi_bready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (1'b0),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (axi_rready),
      .o_irq         (irq)
  );

  // Control outputs, each checked on its own
  localparam int NUM_CONTROLS = 11;
  localparam string CONTROL_NAMES[NUM_CONTROLS] = '{
      "o_axil_awready",
      "o_axil_wready",
      "o_axil_bvalid",
      "o_axil_arready",
      "o_axil_rvalid",
      "o_axi_awvalid",
      "o_axi_wvalid",
      "o_axi_bready",
      "o_axi_arvalid",
      "o_axi_rready",
      "o_irq"
  };

  logic [NUM_CONTROLS-1:0] controls;
  assign controls = {
    irq,
    axi_rready,
    axi_arvalid,
    axi_bready,
    axi_wvalid,
    axi_awvalid,
    axil_rvalid,
    axil_arready,
    axil_bvalid,
    axil_wready,
    axil_awready
  };

  int unknown_cycles[NUM_CONTROLS];
  int first_known[NUM_CONTROLS];
  int cycle = 0;
  int failures = 0;
  int start_unknown = -1;

  initial begin
    foreach (first_known[index]) first_known[index] = -1;
  end

  // Data outputs are reported, not judged: they are qualified by the valids
  function automatic int unknown_bits(input logic [1023:0] value, input int width);
    int count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) count++;
    end
    return count;
  endfunction

  function automatic int data_unknown_bits();
    return unknown_bits(
        1024'({dac_i, dac_q}), 2 * NUM_BANDS * DAC_W
    ) + unknown_bits(
        1024'({axil_bresp, axil_rresp, axil_rdata}), 4 + REG_DATA_W
    ) + unknown_bits(
        1024'({axi_awaddr, axi_wdata, axi_wstrb, axi_wlast}),
        AXI_ADDR_W + AXI_DATA_W + AXI_DATA_W / 8 + 1
    );
  endfunction

  // Sample between edges, once the outputs have settled
  always @(negedge clk) begin
    if (cycle == 0) start_unknown = data_unknown_bits();
    for (int index = 0; index < NUM_CONTROLS; index++) begin
      if (!$isunknown(controls[index])) begin
        if (first_known[index] < 0) first_known[index] = cycle;
      end else if (cycle >= KNOWN_FROM) begin
        unknown_cycles[index]++;
      end
    end
    cycle++;
  end


  initial begin
    repeat (ADC_RESET_CYCLES) @(posedge clk);
    adc_rst_n <= '1;
    repeat (RESET_CYCLES - ADC_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (AFTER_CYCLES) @(posedge clk);
    @(negedge clk);

    for (int index = 0; index < NUM_CONTROLS; index++) begin
      if (unknown_cycles[index] != 0 || first_known[index] < 0) begin
        $error("%s unknown in %0d cycles from cycle %0d on (first known in cycle %0d)",
               CONTROL_NAMES[index], unknown_cycles[index], KNOWN_FROM, first_known[index]);
        failures++;
      end else begin
        $display("%s known from cycle %0d, value %b at the end", CONTROL_NAMES[index],
                 first_known[index], controls[index]);
      end
    end
    $display("data output bits unknown in the first cycle %0d, at the end %0d", start_unknown,
             data_unknown_bits());

    if (failures == 0) $display("PASS reset from x: %0d control outputs known", NUM_CONTROLS);
    else $display("FAIL reset from x: %0d of %0d control outputs unknown", failures, NUM_CONTROLS);
    $finish;
  end

endmodule
