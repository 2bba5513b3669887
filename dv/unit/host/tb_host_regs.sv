// Register slave: decode, SLVERR, W1C, refusals, write first, reset mid-transfer
module tb_host_regs;
  import jsh_pkg::*;
  import jsh_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_ACCESSES = 3000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Offsets inside a unit window that the unit stubs answer specially
  localparam logic [7:0] OFFSET_ERROR = 8'hFC;
  localparam logic [7:0] OFFSET_LOCKED = 8'hF8;
  localparam logic [7:0] OFFSET_BAD_ARG = 8'hF4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jsh_axil_if axil (.clk(clk));
  reg_req_t [NUM_REG_UNITS-1:0] req;
  reg_rsp_t [NUM_REG_UNITS-1:0] rsp;
  logic [NUM_IRQ-1:0] irq_set = '0;
  logic irq;

  jsh_host_regs dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .o_req         (req),
      .i_rsp         (rsp),
      .i_irq_set     (irq_set),
      .o_irq         (irq)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Unit stubs: own memory, random latency, one response per held request
  typedef struct {
    int unit;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] data;
  } access_t;

  access_t unit_log[$];
  logic [REG_DATA_W-1:0] unit_mem[NUM_REG_UNITS][logic [REG_ADDR_W-1:0]];
  logic [NUM_REG_UNITS-1:0] responded_last;

  function automatic logic [REG_DATA_W-1:0] default_value(input logic [REG_ADDR_W-1:0] addr);
    return 32'h9E37_79B1 * {16'd0, addr} + 32'h1234;
  endfunction

  function automatic logic [REG_DATA_W-1:0] unit_read(input int unit,
                                                      input logic [REG_ADDR_W-1:0] addr);
    if (unit_mem[unit].exists(addr)) return unit_mem[unit][addr];
    return default_value(addr);
  endfunction

  for (genvar unit = 0; unit < NUM_REG_UNITS; unit++) begin : g_unit
    bit served = 1'b0;
    int wait_cycles = 0;

    always @(posedge clk) begin
      rsp[unit] <= '0;
      responded_last[unit] <= 1'b0;
      if (!rst_n) begin
        served <= 1'b0;
        wait_cycles <= 0;
      end else if (req[unit].valid && !served) begin
        if (responded_last[unit]) begin
          fail($sformatf("unit %0d: new request in the cycle after a response", unit));
        end
        if (wait_cycles > 0) begin
          wait_cycles <= wait_cycles - 1;
        end else begin
          access_t  entry;
          reg_rsp_t answer;
          entry.unit  = unit;
          entry.write = req[unit].write;
          entry.addr  = req[unit].addr;
          entry.data  = req[unit].wdata;
          unit_log.push_back(entry);
          answer = '0;
          answer.valid = 1'b1;
          if (req[unit].addr[7:0] == OFFSET_ERROR) begin
            answer.error = 1'b1;
          end else if (req[unit].write && req[unit].addr[7:0] == OFFSET_LOCKED) begin
            answer.refused = 1'b1;
            answer.rdata   = 32'(CMD_WRITE_LOCKED);
          end else if (req[unit].write && req[unit].addr[7:0] == OFFSET_BAD_ARG) begin
            answer.refused = 1'b1;
            answer.rdata   = 32'(CMD_BAD_ARG);
          end else if (req[unit].write) begin
            unit_mem[unit][req[unit].addr] = req[unit].wdata;
          end else begin
            answer.rdata = unit_read(unit, req[unit].addr);
          end
          rsp[unit] <= answer;
          responded_last[unit] <= 1'b1;
          served <= 1'b1;
        end
      end else if (!req[unit].valid) begin
        served <= 1'b0;
        wait_cycles <= $urandom_range(0, 4);
      end
    end
  end

  // Expected routing, from the register map of the interface chapter
  typedef enum {
    ROUTE_HOST,
    ROUTE_UNIT,
    ROUTE_SLVERR
  } route_e;

  function automatic route_e route_of(input logic [REG_ADDR_W-1:0] addr, output int unit);
    int a = int'(addr);
    unit = -1;
    if (a < 'h400) return ROUTE_HOST;
    if (a < 'h600) begin
      unit = (a < 'h500) ? int'(RU_INPUT0) : int'(RU_INPUT1);
      return (a < 'h400 + NUM_BANDS * 'h100) ? ROUTE_UNIT : ROUTE_SLVERR;
    end
    if (a >= 'h800 && a < 'hC00) begin
      unit = int'(RU_NCO);
      return (a < 'h800 + NUM_BANDS * 'h200) ? ROUTE_UNIT : ROUTE_SLVERR;
    end
    if (a >= 'h1000 && a < 'h1800) begin
      unit = int'(RU_SCHED);
      return ROUTE_UNIT;
    end
    if (a >= 'h1800 && a < 'h1C00) begin
      unit = int'(RU_LOOP);
      return ROUTE_UNIT;
    end
    if (a >= 'h1C00 && a < 'h2000) begin
      unit = int'(RU_MEAS);
      return ROUTE_UNIT;
    end
    if (a >= 'h2000 && a < 'h2400) begin
      unit = int'(RU_MTM);
      return ROUTE_UNIT;
    end
    if (a >= 'h2400 && a < 'h2800) begin
      unit = int'(RU_ACQ);
      return ROUTE_UNIT;
    end
    if (a >= 'h2800 && a < 'h2C00) begin
      unit = int'(RU_CAL);
      return ROUTE_UNIT;
    end
    if (a >= 'h4000 && a < 'h4000 + NUM_CHANNELS * 'h20) begin
      unit = int'(RU_SCHED);
      return ROUTE_UNIT;
    end
    return ROUTE_SLVERR;
  endfunction

  // Host-side model of the host window
  logic [REG_DATA_W-1:0] model_scratch = '0;
  logic [NUM_IRQ-1:0] model_irq_status = '0;
  logic [NUM_IRQ-1:0] model_irq_enable = '0;
  logic [REG_DATA_W-1:0] model_refusal = '0;

  // AXI4-Lite master with random delays, strobes and idle values
  jsh_axil_driver host = new(axil);

  initial begin
    host.max_delay = 3;
    host.scramble = 1;
  end

  // Expected results of one access, checked against the unit log
  task automatic check_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                             input logic [1:0] resp);
    int unit;
    route_e route;
    logic [1:0] expect_resp;
    logic [REG_ADDR_W-1:0] aligned;
    aligned = {addr[REG_ADDR_W-1:2], 2'b00};
    route = route_of(aligned, unit);
    expect_resp = OKAY;
    if (route == ROUTE_SLVERR) begin
      expect_resp = SLVERR;
    end else if (route == ROUTE_HOST) begin
      case (aligned)
        REG_ID, REG_BUILD, REG_REFUSAL: ;
        REG_IRQ_STATUS: model_irq_status &= ~data[NUM_IRQ-1:0];
        REG_IRQ_ENABLE: model_irq_enable = data[NUM_IRQ-1:0];
        REG_SCRATCH: model_scratch = data;
        default: expect_resp = SLVERR;
      endcase
    end else begin
      if (unit_log.size() != 1) begin
        fail($sformatf("write %h: %0d unit accesses", aligned, unit_log.size()));
      end else begin
        access_t entry = unit_log.pop_front();
        if (entry.unit != unit || !entry.write || entry.addr != aligned || entry.data != data) begin
          fail($sformatf(
               "write %h: unit %0d saw unit %0d write %0b addr %h data %h",
               aligned,
               unit,
               entry.unit,
               entry.write,
               entry.addr,
               entry.data
               ));
        end
      end
      if (aligned[7:0] == OFFSET_ERROR) begin
        expect_resp = SLVERR;
      end else if (aligned[7:0] == OFFSET_LOCKED || aligned[7:0] == OFFSET_BAD_ARG) begin
        expect_resp = SLVERR;
        model_refusal = {
          aligned, 12'd0, (aligned[7:0] == OFFSET_LOCKED) ? 4'(CMD_WRITE_LOCKED) : 4'(CMD_BAD_ARG)
        };
        model_irq_status[IRQ_CMD_REFUSED] = 1'b1;
      end
    end
    if (route != ROUTE_UNIT && unit_log.size() != 0) begin
      fail($sformatf("write %h reached a unit", aligned));
      unit_log.delete();
    end
    if (resp !== expect_resp) begin
      fail($sformatf("write %h: response %b, expected %b", aligned, resp, expect_resp));
    end
  endtask

  task automatic check_read(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                            input logic [1:0] resp);
    int unit;
    route_e route;
    logic [1:0] expect_resp;
    logic [REG_DATA_W-1:0] expect_data;
    logic [REG_ADDR_W-1:0] aligned;
    aligned = {addr[REG_ADDR_W-1:2], 2'b00};
    route = route_of(aligned, unit);
    expect_resp = OKAY;
    expect_data = '0;
    if (route == ROUTE_SLVERR) begin
      expect_resp = SLVERR;
    end else if (route == ROUTE_HOST) begin
      case (aligned)
        REG_ID: expect_data = 32'h4A53_4801;
        REG_BUILD: expect_data = NUM_BANDS | (NUM_LANES << 4) | (NUM_CHANNELS << 8);
        REG_IRQ_STATUS: expect_data = 32'(model_irq_status);
        REG_IRQ_ENABLE: expect_data = 32'(model_irq_enable);
        REG_REFUSAL: expect_data = model_refusal;
        REG_SCRATCH: expect_data = model_scratch;
        default: expect_resp = SLVERR;
      endcase
    end else begin
      if (unit_log.size() != 1) begin
        fail($sformatf("read %h: %0d unit accesses", aligned, unit_log.size()));
      end else begin
        access_t entry = unit_log.pop_front();
        if (entry.unit != unit || entry.write || entry.addr != aligned) begin
          fail($sformatf(
               "read %h: unit %0d saw unit %0d write %0b addr %h",
               aligned,
               unit,
               entry.unit,
               entry.write,
               entry.addr
               ));
        end
      end
      if (aligned[7:0] == OFFSET_ERROR) begin
        expect_resp = SLVERR;
      end else begin
        expect_data = unit_read(unit, aligned);
      end
    end
    if (route != ROUTE_UNIT && unit_log.size() != 0) begin
      fail($sformatf("read %h reached a unit", aligned));
      unit_log.delete();
    end
    if (resp !== expect_resp || data !== expect_data) begin
      fail($sformatf("read %h: %h/%b, expected %h/%b", aligned, data, resp, expect_data, expect_resp
           ));
    end
  endtask

  // Random addresses over every window, the holes and the special offsets
  function automatic logic [REG_ADDR_W-1:0] random_address();
    int pick = $urandom_range(0, 13);
    logic [REG_ADDR_W-1:0] addr;
    case (pick)
      0: addr = 16'($urandom_range(0, 7) * 4);
      1: addr = 16'h0400 + 16'($urandom_range(0, 'h1FF));
      2: addr = 16'h0800 + 16'($urandom_range(0, 'h3FF));
      3: addr = 16'h1000 + 16'($urandom_range(0, 'h7FF));
      4: addr = 16'h1800 + 16'($urandom_range(0, 'h3FF));
      5: addr = 16'h1C00 + 16'($urandom_range(0, 'h3FF));
      6: addr = 16'h2000 + 16'($urandom_range(0, 'hBFF));
      7: addr = 16'h4000 + 16'($urandom_range(0, 'hBFF));
      8: addr = 16'($urandom);
      9: addr = {8'($urandom_range(4, 'h1F) << 2), OFFSET_ERROR};
      10: addr = {8'($urandom_range(4, 'h1F) << 2), OFFSET_LOCKED};
      11: addr = {8'($urandom_range(4, 'h1F) << 2), OFFSET_BAD_ARG};
      12: addr = 16'h0600 + 16'($urandom_range(0, 'h1FF));
      default: addr = REG_SCRATCH;
    endcase
    // Keep random writes away from the interrupt registers, which the
    // directed phase checks
    if (addr[15:2] == REG_IRQ_STATUS[15:2] || addr[15:2] == REG_IRQ_ENABLE[15:2]) begin
      addr = REG_SCRATCH;
    end
    return addr;
  endfunction

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.arvalid = 1'b0;
    axil.bready  = 1'b0;
    axil.rready  = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    unit_log.delete();
    model_scratch = '0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_refusal = '0;
  endtask

  // No ready and no response valid from the first edge in reset up to and
  // including the first edge out of it
  always @(posedge clk) begin
    if ($past(!rst_n) && (axil.awready || axil.wready || axil.arready)) begin
      fail("ready in reset or in the cycle after it");
    end
    if ($past(!rst_n) && (axil.bvalid || axil.rvalid)) begin
      fail("response valid in reset or in the cycle after it");
    end
  end

  // Interrupt output one cycle behind status and enable, and low after an
  // edge in reset. A reset of one edge leaves the edge before it out of reset.
  always @(posedge clk) begin
    if ($past(rst_n) && irq !== |($past(dut.irq_status_r) & $past(dut.irq_enable_r))) begin
      fail("o_irq does not follow status and enable");
    end
    if (cycle > 0 && $past(!rst_n) && irq !== 1'b0) fail("o_irq high after an edge in reset");
  end

  // A read or a write at a random address, checked
  task automatic random_access();
    logic [1:0] resp;
    logic [REG_DATA_W-1:0] data;
    logic [REG_ADDR_W-1:0] addr;
    addr = random_address();
    if ($urandom_range(0, 1)) begin
      data = $urandom;
      host.write(addr, data, resp);
      check_write(addr, data, resp);
    end else begin
      host.read(addr, data, resp);
      check_read(addr, data, resp);
    end
  endtask

  // Host window against the model, and the interrupt output with it
  task automatic check_host_window(input string where);
    logic [1:0] resp;
    logic [REG_DATA_W-1:0] data;
    logic [REG_ADDR_W-1:0] host_registers[6] = '{
        REG_ID, REG_BUILD, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_REFUSAL, REG_SCRATCH
    };
    foreach (host_registers[k]) begin
      host.read(host_registers[k], data, resp);
      check_read(host_registers[k], data, resp);
    end
    if (irq !== |(model_irq_status & model_irq_enable)) fail($sformatf("o_irq %b %s", irq, where));
  endtask

  // Every host register away from its reset value, the interrupt output high
  task automatic leave_reset_values();
    logic [1:0] resp;
    logic [REG_DATA_W-1:0] scratch;
    scratch = $urandom | 32'h1;
    host.write(REG_SCRATCH, scratch, resp);
    check_write(REG_SCRATCH, scratch, resp);
    host.write(REG_IRQ_ENABLE, 32'h0001_FFFF, resp);
    check_write(REG_IRQ_ENABLE, 32'h0001_FFFF, resp);
    @(negedge clk);
    irq_set = NUM_IRQ'($urandom) | NUM_IRQ'(1);
    model_irq_status |= irq_set;
    @(negedge clk);
    irq_set = '0;
    host.write(16'h1800 | 16'(OFFSET_BAD_ARG), 32'h1, resp);
    check_write(16'h1800 | 16'(OFFSET_BAD_ARG), 32'h1, resp);
    repeat (3) @(negedge clk);
    if (irq !== 1'b1) fail("o_irq low before the one-cycle reset");
  endtask

  // The reset meets a write to a unit window or a read of one, at each step of their way through
  // the slave and the unit. In the first cycle after the reset, which is low at exactly one clock
  // edge, the host offers a read of SCRATCH or IRQ_STATUS, or a write or read in a unit window.
  task automatic case_reset_one();
    logic [1:0] resp;
    logic [REG_DATA_W-1:0] data;
    for (int step = 0; step < 24; step++) begin
      repeat (40) random_access();
      leave_reset_values();
      unit_log.delete();
      host.max_delay = 0;
      fork
        if (step % 2 == 0) host.write(16'h1800 + 16'(4 * step), $urandom, resp);
        else host.read(16'h1C00 + 16'(4 * step), data, resp);
        repeat (step / 2) @(negedge clk);
      join_any
      disable fork;
      reset_dut(1);
      case (step % 4)
        0: begin
          host.read(REG_SCRATCH, data, resp);
          check_read(REG_SCRATCH, data, resp);
        end
        1: begin
          host.read(REG_IRQ_STATUS, data, resp);
          check_read(REG_IRQ_STATUS, data, resp);
        end
        2: begin
          data = $urandom;
          host.write(16'h1000 + 16'(4 * step), data, resp);
          check_write(16'h1000 + 16'(4 * step), data, resp);
        end
        default: begin
          host.read(16'h2400 + 16'(4 * step), data, resp);
          check_read(16'h2400 + 16'(4 * step), data, resp);
        end
      endcase
      host.max_delay = 3;
      check_host_window($sformatf("after the one-cycle reset of step %0d", step));
    end
  endtask

  task automatic finish_test();
    repeat (5) @(negedge clk);
    if (errors == 0) begin
      $display("PASS: %s", (test_name == "reset_one") ? "one-cycle resets in mid-transfer" :
               $sformatf("%0d random accesses and directed checks", RANDOM_ACCESSES));
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "host_regs");
    end
  endtask

  string test_name;

  initial begin
    logic [1:0] resp;
    logic [REG_DATA_W-1:0] data;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    reset_dut(5);
    repeat (3) @(negedge clk);
    if (test_name == "reset_one") begin
      case_reset_one();
      finish_test();
    end

    // Fixed registers
    host.read(REG_ID, data, resp);
    check_read(REG_ID, data, resp);
    host.read(REG_BUILD, data, resp);
    check_read(REG_BUILD, data, resp);

    // Random accesses with random backpressure
    for (int access = 0; access < RANDOM_ACCESSES; access ++) begin
      host.max_delay = (access % 500 < 250) ? 0 : 4;
      random_access();
    end
    host.max_delay = 3;

    // A refused write sets CMD_REFUSED and REFUSAL
    host.write(16'h1000 | 16'(OFFSET_LOCKED), 32'hDEAD_BEEF, resp);
    check_write(16'h1000 | 16'(OFFSET_LOCKED), 32'hDEAD_BEEF, resp);
    host.read(REG_REFUSAL, data, resp);
    check_read(REG_REFUSAL, data, resp);
    host.read(REG_IRQ_STATUS, data, resp);
    check_read(REG_IRQ_STATUS, data, resp);
    if (!data[IRQ_CMD_REFUSED]) fail("CMD_REFUSED not set by a refused write");

    // Interrupt sets, enable and write one to clear
    @(negedge clk);
    irq_set = 13'h1A5A;
    @(negedge clk);
    irq_set = '0;
    model_irq_status |= 13'h1A5A;
    host.write(REG_IRQ_ENABLE, 32'h0000_0010, resp);
    check_write(REG_IRQ_ENABLE, 32'h0000_0010, resp);
    repeat (3) @(negedge clk);
    if (irq !== 1'b1) fail("o_irq low with an enabled status bit set");
    host.write(REG_IRQ_STATUS, 32'h0000_0010, resp);
    check_write(REG_IRQ_STATUS, 32'h0000_0010, resp);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("o_irq high after its status bit was cleared");
    host.read(REG_IRQ_STATUS, data, resp);
    check_read(REG_IRQ_STATUS, data, resp);

    // A bit set in the cycle of its clear stays set: hold the set of bit 7
    // over the whole clear of bits 7 and 3
    @(negedge clk);
    irq_set[7] = 1'b1;
    irq_set[3] = 1'b0;
    host.write(REG_IRQ_STATUS, 32'h0000_0088, resp);
    irq_set[7] = 1'b0;
    model_irq_status[3] = 1'b0;
    model_irq_status[7] = 1'b1;
    if (resp !== OKAY) fail("IRQ_STATUS write refused");
    host.read(REG_IRQ_STATUS, data, resp);
    check_read(REG_IRQ_STATUS, data, resp);

    // Write first: address, data and read address accepted together
    repeat (3) @(negedge clk);
    unit_log.delete();
    axil.awaddr  = 16'h1004;
    axil.wdata   = 32'h0BAD_F00D;
    axil.araddr  = 16'h1004;
    axil.awvalid = 1'b1;
    axil.wvalid  = 1'b1;
    axil.arvalid = 1'b1;
    @(posedge clk);
    if (!(axil.awready && axil.wready && axil.arready)) fail("slave not ready for the write-first check");
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.arvalid = 1'b0;
    fork
      host.write_response(resp);
      host.read_response(data, resp);
    join
    if (unit_log.size() != 2) begin
      fail($sformatf("write-first: %0d unit accesses", unit_log.size()));
    end else if (!unit_log[0].write || unit_log[1].write) begin
      fail("read served before the write that was pending with it");
    end else if (data !== 32'h0BAD_F00D) begin
      fail("read after the write returned the old value");
    end
    unit_log.delete();

    // Reset in mid-transfer, then an access in the first cycle after it
    host.write(REG_SCRATCH, 32'h5555_AAAA, resp);
    fork
      begin
        host.write_channels(16'h1800, 32'h1);
      end
      begin
        repeat (2) @(negedge clk);
      end
    join
    reset_dut(3);
    host.max_delay = 0;
    host.read_address(REG_SCRATCH);
    host.max_delay = 3;
    host.read_response(data, resp);
    check_read(REG_SCRATCH, data, resp);
    host.read(16'h1000, data, resp);
    check_read(16'h1000, data, resp);

    // Reset with a read response held by the host
    host.read_address(16'h1C00);
    repeat (4) @(negedge clk);
    reset_dut(2);
    host.max_delay = 0;
    host.write_channels(REG_SCRATCH, 32'h7);
    host.max_delay = 3;
    host.write_response(resp);
    check_write(REG_SCRATCH, 32'h7, resp);
    host.read(REG_SCRATCH, data, resp);
    check_read(REG_SCRATCH, data, resp);

    finish_test();
  end

endmodule
