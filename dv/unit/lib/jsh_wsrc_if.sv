// Write port of one AXI master source (address, data and response)
interface jsh_wsrc_if (
    input logic clk,
    input logic rst_n
);
  import jsh_pkg::*;

  logic aw_valid;
  axi_req_t aw;
  logic aw_ready = 1'b0;
  logic w_valid;
  logic [AXI_DATA_W-1:0] w_data;
  logic w_last;
  logic w_ready = 1'b0;
  logic b_valid = 1'b0;
  logic [1:0] b_resp = '0;
endinterface
