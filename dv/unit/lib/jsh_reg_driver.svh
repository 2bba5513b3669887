// Requests on the internal register bus, one at a time

class jsh_reg_driver;
  virtual jsh_reg_if vif;
  logic [REG_ADDR_W-1:0] base;
  semaphore lock;

  // Drive the request on the falling edge, or at once when the caller is on a rising edge
  bit drive_on_falling = 1;
  // From the rising edge: wait for one before the request rather than after the response
  bit edge_first = 0;
  // Sample the response on falling edges and drop the request in that half cycle
  bit sample_on_falling = 0;
  // Give up after this many edges without a response (0 waits for the watchdog)
  int timeout_cycles = 0;

  // Edges from the request to its response, of the last access
  int latency = 0;
  int accesses = 0;

  function new(virtual jsh_reg_if vif, logic [REG_ADDR_W-1:0] base = '0);
    this.vif = vif;
    this.base = base;
    lock = new(1);
  endfunction

  // A response with valid low means the access timed out
  task access(bit write, logic [REG_ADDR_W-1:0] offset, logic [REG_DATA_W-1:0] wdata,
              output reg_rsp_t rsp);
    lock.get(1);
    if (drive_on_falling) @(negedge vif.clk);
    else if (edge_first) @(posedge vif.clk);
    vif.req <= '{valid: 1'b1, write: write, addr: base + offset, wdata: wdata};

    latency = 0;
    do begin
      if (sample_on_falling) @(negedge vif.clk);
      else @(posedge vif.clk);
      latency++;
    end while (!vif.rsp.valid && (timeout_cycles == 0 || latency < timeout_cycles));
    rsp = vif.rsp;

    // The request stays low for at least one rising edge before the next one, which every unit
    // asserts. Dropping it after the sampling edge keeps it valid in the response cycle.
    if (drive_on_falling && !sample_on_falling) @(negedge vif.clk);
    vif.req <= '0;
    if (!drive_on_falling && !edge_first) @(posedge vif.clk);
    accesses++;
    lock.put(1);
  endtask

  // A request put on the bus at once, for the first cycle after a reset, by a caller that holds
  // the lock. It gives up after limit edges, and the request is low at the edge after the answer.
  task offer_now(bit write, logic [REG_ADDR_W-1:0] offset, logic [REG_DATA_W-1:0] wdata, int limit,
                 output reg_rsp_t rsp);
    vif.req <= '{valid: 1'b1, write: write, addr: base + offset, wdata: wdata};
    latency = 0;
    do begin
      @(posedge vif.clk);
      latency++;
    end while (!vif.rsp.valid && latency < limit);
    rsp = vif.rsp;
    vif.req <= '0;
    @(posedge vif.clk);
    accesses++;
  endtask

  task write(logic [REG_ADDR_W-1:0] offset, logic [REG_DATA_W-1:0] wdata, output reg_rsp_t rsp);
    access(1'b1, offset, wdata, rsp);
  endtask

  task read(logic [REG_ADDR_W-1:0] offset, output logic [REG_DATA_W-1:0] rdata,
            output reg_rsp_t rsp);
    access(1'b0, offset, '0, rsp);
    rdata = rsp.rdata;
  endtask
endclass
