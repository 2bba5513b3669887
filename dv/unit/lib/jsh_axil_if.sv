// Host AXI4-Lite port, driven by the testbench
interface jsh_axil_if (
    input logic clk
);
  import jsh_pkg::*;

  logic [REG_ADDR_W-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [REG_DATA_W-1:0] wdata = '0;
  logic [3:0] wstrb = 4'hF;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [REG_ADDR_W-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [REG_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
endinterface
