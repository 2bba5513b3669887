// Top-level testbench: the design, its clocks and interfaces, and the test named by +TEST
module tb;
  import jsh_pkg::*;
  import jsh_model_pkg::*;
  import jsh_tb_pkg::*;

  jsh_core_if core ();
  jsh_axil_if axil (
      .clk  (core.clk),
      .rst_n(core.rst_n)
  );
  jsh_axi_if axi (
      .clk  (core.clk),
      .rst_n(core.rst_n)
  );
  jsh_adc_if adc[NUM_BANDS] ();

  logic [NUM_BANDS-1:0] adc_clk;
  logic [NUM_BANDS-1:0] adc_rst_n;
  logic [NUM_BANDS-1:0] adc_valid;
  logic [NUM_BANDS-1:0][ADC_W-1:0] adc_i;
  logic [NUM_BANDS-1:0][ADC_W-1:0] adc_q;
  logic [NUM_BANDS-1:0][DAC_W-1:0] dac_i;
  logic [NUM_BANDS-1:0][DAC_W-1:0] dac_q;
  logic irq;

  virtual jsh_adc_if adc_handles[NUM_BANDS];

  assign core.irq = irq;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    assign adc_clk[b] = adc[b].clk;
    assign adc_rst_n[b] = adc[b].rst_n;
    assign adc_valid[b] = adc[b].valid;
    assign adc_i[b] = adc[b].data_i;
    assign adc_q[b] = adc[b].data_q;
    assign adc[b].dac_i = dac_i[b];
    assign adc[b].dac_q = dac_q[b];
    initial adc_handles[b] = adc[b];

`ifndef JSH_GATE
    // The flat netlist has no such name, so a test that holds the FIFO stops
    // at gate level rather than run without the hold
    always @(adc[b].hold_fifo) begin
      if (adc[b].hold_fifo) force dut.g_band[b].u_sample_in.fifo_rd_ready = 1'b0;
      else release dut.g_band[b].u_sample_in.fifo_rd_ready;
    end
`else
    always @(posedge adc[b].hold_fifo) $fatal(1, "the input FIFO hold needs the RTL, not a netlist");
`endif
  end

  jsh_top dut (
      .i_clk(core.clk),
      .i_rst_n(core.rst_n),
      .i_adc_clk(adc_clk),
      .i_adc_rst_n(adc_rst_n),
      .i_adc_valid(adc_valid),
      .i_adc_i(adc_i),
      .i_adc_q(adc_q),
      .o_dac_i(dac_i),
      .o_dac_q(dac_q),
      .i_axil_awaddr(axil.awaddr),
      .i_axil_awvalid(axil.awvalid),
      .o_axil_awready(axil.awready),
      .i_axil_wdata(axil.wdata),
      .i_axil_wstrb(axil.wstrb),
      .i_axil_wvalid(axil.wvalid),
      .o_axil_wready(axil.wready),
      .o_axil_bresp(axil.bresp),
      .o_axil_bvalid(axil.bvalid),
      .i_axil_bready(axil.bready),
      .i_axil_araddr(axil.araddr),
      .i_axil_arvalid(axil.arvalid),
      .o_axil_arready(axil.arready),
      .o_axil_rdata(axil.rdata),
      .o_axil_rresp(axil.rresp),
      .o_axil_rvalid(axil.rvalid),
      .i_axil_rready(axil.rready),
      .o_axi_awid(axi.awid),
      .o_axi_awaddr(axi.awaddr),
      .o_axi_awlen(axi.awlen),
      .o_axi_awsize(axi.awsize),
      .o_axi_awburst(axi.awburst),
      .o_axi_awvalid(axi.awvalid),
      .i_axi_awready(axi.awready),
      .o_axi_wdata(axi.wdata),
      .o_axi_wstrb(axi.wstrb),
      .o_axi_wlast(axi.wlast),
      .o_axi_wvalid(axi.wvalid),
      .i_axi_wready(axi.wready),
      .i_axi_bid(axi.bid),
      .i_axi_bresp(axi.bresp),
      .i_axi_bvalid(axi.bvalid),
      .o_axi_bready(axi.bready),
      .o_axi_arid(axi.arid),
      .o_axi_araddr(axi.araddr),
      .o_axi_arlen(axi.arlen),
      .o_axi_arsize(axi.arsize),
      .o_axi_arburst(axi.arburst),
      .o_axi_arvalid(axi.arvalid),
      .i_axi_arready(axi.arready),
      .i_axi_rid(axi.rid),
      .i_axi_rdata(axi.rdata),
      .i_axi_rresp(axi.rresp),
      .i_axi_rlast(axi.rlast),
      .i_axi_rvalid(axi.rvalid),
      .o_axi_rready(axi.rready),
      .o_irq(irq)
  );

  jsh_test test;

  task automatic conclude(string name);
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask

  // Cycle watchdog
  always @(posedge core.clk) begin
    if (test != null && test.cfg.watchdog_cycles != 0 && core.cycles > test.cfg.watchdog_cycles) begin
      jsh_check::fail($sformatf("watchdog: no end after %0d core cycles", test.cfg.watchdog_cycles
                      ));
      conclude("watchdog");
    end
  end

  initial begin
    string name;
    int seed;
    core.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "one_channel";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    test = jsh_make_test(name);
    if (test == null) begin
      jsh_check::fail($sformatf("no test named %s", name));
      conclude(name);
    end
    wait (adc_handles[NUM_BANDS-1] != null);
    // Without the design behind them the port checks have nothing to look at
    if ($test$plusargs("LOOPBACK")) $assertoff;
    // From a random start state the RAM wrappers, which have no reset, can see
    // any enable and address until the core reset has been applied
    if ($test$plusargs("RANDOM_START")) begin
      $assertoff;
      fork
        begin
          @(posedge core.rst_n);
          $asserton;
        end
      join_none
    end
    test.run(core, axil, axi, adc_handles);
    conclude(name);
  end
endmodule
