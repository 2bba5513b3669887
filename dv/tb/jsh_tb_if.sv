// Testbench interfaces of the top-level ports

interface jsh_core_if;
  logic clk;
  logic rst_n;
  logic irq;
  longint unsigned cycles = 0;

  initial begin
    clk = 0;
    forever #1.5ns clk = ~clk;
  end

  always @(posedge clk) cycles <= cycles + 1;
endinterface

interface jsh_adc_if;
  import jsh_pkg::*;

  logic clk;
  logic rst_n;
  logic valid;
  logic [ADC_W-1:0] data_i;
  logic [ADC_W-1:0] data_q;
  logic [DAC_W-1:0] dac_i;
  logic [DAC_W-1:0] dac_q;

  // Half period in ns, set by the test before the clock starts
  real half_period = 0.0;

  // Holds the read side of the band's input FIFO
  logic hold_fifo = 1'b0;

  initial begin
    clk = 0;
    wait (half_period > 0.0);
    forever #(half_period) clk = ~clk;
  end
endinterface

interface jsh_axil_if (
    input logic clk,
    input logic rst_n
);
  import jsh_pkg::*;

  // Outputs are only defined once a clock edge has seen the synchronous reset
  bit reset_applied;
  always @(posedge clk) if (rst_n === 1'b0) reset_applied <= 1;

  logic [REG_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [REG_DATA_W-1:0] wdata;
  logic [REG_DATA_W/8-1:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [REG_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [REG_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  // Responses hold until taken. A reset sampled at the next edge ends the hold, which only
  // shows with a reset that is low at a single edge.
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=>
                   !$past(rst_n) || bvalid && $stable(bresp))
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=>
                   !$past(rst_n) || rvalid && $stable(rdata) && $stable(rresp))
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  // Nothing is taken or answered after an edge in reset, up to the first edge out of it
  a_quiet_after_reset :
  assert property (@(posedge clk) reset_applied && !$past(
      rst_n
  ) |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
endinterface

interface jsh_axi_if (
    input logic clk,
    input logic rst_n
);
  import jsh_pkg::*;

  // Outputs are only defined once a clock edge has seen the synchronous reset
  bit reset_applied;
  always @(posedge clk) if (rst_n === 1'b0) reset_applied <= 1;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // The master holds every request until it is taken, or until a reset is sampled
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=>
                   !$past(rst_n) || awvalid && $stable(awid) && $stable(awaddr) && $stable(awlen)
                   && $stable(awsize) && $stable(awburst))
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=>
                   !$past(rst_n) || wvalid && $stable(wdata) && $stable(wstrb) && $stable(wlast))
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=>
                   !$past(rst_n) || arvalid && $stable(arid) && $stable(araddr) && $stable(arlen)
                   && $stable(arsize) && $stable(arburst))
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));

  // Bursts are INCR of 8-byte beats with every strobe set
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awsize == 3'd3 && awburst == 2'b01 && awaddr[2:0] == 3'b0)
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> arsize == 3'd3 && arburst == 2'b01 && araddr[2:0] == 3'b0)
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1)
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> {1'b0, awaddr[11:0]} + ((13'(awlen) + 13'd1) << 3) <= 13'h1000)
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> {1'b0, araddr[11:0]} + ((13'(arlen) + 13'd1) << 3) <= 13'h1000)
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));

  // No request and no accepted response after an edge in reset, up to the first edge out of it
  a_quiet_after_reset :
  assert property (@(posedge clk) reset_applied && !$past(
      rst_n
  ) |-> !awvalid && !wvalid && !arvalid && !(bvalid && bready) && !(rvalid && rready))
  else jsh_model_pkg::jsh_check::fail($sformatf("%m failed"));
endinterface
