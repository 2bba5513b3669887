// One unit's port on the internal register bus
interface jsh_reg_if (
    input logic clk
);
  import jsh_pkg::*;

  reg_req_t req = '0;
  reg_rsp_t rsp;
endinterface
