// AXI4-Lite master on the host port. Every channel is driven on the falling edge, and a
// transfer happens on the rising edge where valid and ready are both high.

class jsh_axil_driver;
  virtual jsh_axil_if vif;

  // Each channel waits 0 to max_delay falling edges before it starts
  int max_delay = 0;
  // Random byte strobes on writes, and random address and data between transfers
  bit scramble = 0;
  // BREADY and RREADY stay high, so a response is taken in the cycle it appears
  bit ready_always = 0;

  function new(virtual jsh_axil_if vif);
    this.vif = vif;
  endfunction

  task delay();
    repeat ($urandom_range(0, max_delay)) @(negedge vif.clk);
  endtask

  function void hold_ready();
    ready_always = 1;
    vif.bready = 1'b1;
    vif.rready = 1'b1;
  endfunction

  task write_channels(logic [REG_ADDR_W-1:0] addr, logic [REG_DATA_W-1:0] data);
    fork
      begin
        delay();
        vif.awaddr  = addr;
        vif.awvalid = 1'b1;
        do @(posedge vif.clk); while (!vif.awready);
        @(negedge vif.clk);
        vif.awvalid = 1'b0;
        if (scramble) vif.awaddr = $urandom;
      end
      begin
        delay();
        vif.wdata = data;
        if (scramble) vif.wstrb = 4'($urandom);
        vif.wvalid = 1'b1;
        do @(posedge vif.clk); while (!vif.wready);
        @(negedge vif.clk);
        vif.wvalid = 1'b0;
        if (scramble) vif.wdata = $urandom;
      end
    join
  endtask

  task write_response(output logic [1:0] resp);
    if (!ready_always) begin
      delay();
      vif.bready = 1'b1;
    end
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    if (!ready_always) begin
      @(negedge vif.clk);
      vif.bready = 1'b0;
    end
  endtask

  task write(logic [REG_ADDR_W-1:0] addr, logic [REG_DATA_W-1:0] data, output logic [1:0] resp);
    write_channels(addr, data);
    write_response(resp);
  endtask

  task read_address(logic [REG_ADDR_W-1:0] addr);
    delay();
    vif.araddr  = addr;
    vif.arvalid = 1'b1;
    do @(posedge vif.clk); while (!vif.arready);
    @(negedge vif.clk);
    vif.arvalid = 1'b0;
    if (scramble) vif.araddr = $urandom;
  endtask

  task read_response(output logic [REG_DATA_W-1:0] data, output logic [1:0] resp);
    if (!ready_always) begin
      delay();
      vif.rready = 1'b1;
    end
    do @(posedge vif.clk); while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    if (!ready_always) begin
      @(negedge vif.clk);
      vif.rready = 1'b0;
    end
  endtask

  task read(logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data,
            output logic [1:0] resp);
    read_address(addr);
    read_response(data, resp);
  endtask
endclass
