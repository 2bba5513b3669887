// Register access over AXI4-Lite, reported to the model in bus order

class jsh_axil_master;
  virtual jsh_axil_if vif;
  jsh_ref_model model;
  jsh_coverage cov;
  // Named in std, since the second simulator loses the implicit import of std once a package
  // class holds a covergroup
  std::semaphore lock;
  int timeout_cycles = 4000;
  int accesses = 0;

  function new(virtual jsh_axil_if vif, jsh_ref_model model);
    this.vif = vif;
    this.model = model;
    lock = new(1);
  endfunction

  task idle();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.rready  <= 0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endtask

  virtual task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    bit address_done;
    bit data_done;
    int cycles;
    lock.get();
    address_done = 0;
    data_done = 0;
    cycles = 0;
    vif.awaddr  <= addr;
    vif.awvalid <= 1;
    vif.wdata   <= data;
    vif.wstrb   <= '1;
    vif.wvalid  <= 1;
    vif.bready  <= 1;
    resp = 2'b11;
    forever begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        address_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        data_done = 1;
        vif.wvalid <= 0;
      end
      if (address_done && data_done && vif.bvalid === 1'b1) begin
        resp = vif.bresp;
        vif.bready <= 0;
        break;
      end
      if (++cycles > timeout_cycles) begin
        jsh_check::fatal($sformatf("register write of 0x%04h got no response", addr));
        idle();
        break;
      end
    end
    accesses++;
    model.reg_write(addr, data, resp);
    if (cov != null) cov.on_write(addr, data, resp);
    lock.put();
  endtask

  virtual task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit address_done;
    int cycles;
    lock.get();
    address_done = 0;
    cycles = 0;
    vif.araddr  <= addr;
    vif.arvalid <= 1;
    vif.rready  <= 1;
    data = '0;
    resp = 2'b11;
    forever begin
      @(posedge vif.clk);
      if (vif.arvalid && vif.arready) begin
        address_done = 1;
        vif.arvalid <= 0;
      end
      if (address_done && vif.rvalid === 1'b1) begin
        data = vif.rdata;
        resp = vif.rresp;
        vif.rready <= 0;
        break;
      end
      if (++cycles > timeout_cycles) begin
        jsh_check::fatal($sformatf("register read of 0x%04h got no response", addr));
        idle();
        break;
      end
    end
    accesses++;
    model.reg_read(addr, data, resp);
    if (cov != null) cov.on_read(addr, data, resp);
    lock.put();
  endtask

  task write_ok(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != 2'b00)
      jsh_check::fail($sformatf("register write 0x%04h = 0x%08h answered %0d", addr, data, resp));
  endtask

  task read_ok(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00) jsh_check::fail($sformatf("register read 0x%04h answered %0d", addr, resp));
  endtask
endclass
