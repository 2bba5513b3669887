// Jinsha-GNSS baseband top level
module jsh_top
  import jsh_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // ADC and calibration DAC, per band
  input  logic [NUM_BANDS-1:0]                  i_adc_clk,
  input  logic [NUM_BANDS-1:0]                  i_adc_rst_n,
  input  logic [NUM_BANDS-1:0]                  i_adc_valid,
  input  logic [NUM_BANDS-1:0][ADC_W-1:0]       i_adc_i,
  input  logic [NUM_BANDS-1:0][ADC_W-1:0]       i_adc_q,
  output logic [NUM_BANDS-1:0][DAC_W-1:0]       o_dac_i,
  output logic [NUM_BANDS-1:0][DAC_W-1:0]       o_dac_q,

  // AXI4-Lite register slave
  input  logic [REG_ADDR_W-1:0]                 i_axil_awaddr,
  input  logic                                  i_axil_awvalid,
  output logic                                  o_axil_awready,
  input  logic [REG_DATA_W-1:0]                 i_axil_wdata,
  input  logic [REG_DATA_W/8-1:0]               i_axil_wstrb,
  input  logic                                  i_axil_wvalid,
  output logic                                  o_axil_wready,
  output logic [1:0]                            o_axil_bresp,
  output logic                                  o_axil_bvalid,
  input  logic                                  i_axil_bready,
  input  logic [REG_ADDR_W-1:0]                 i_axil_araddr,
  input  logic                                  i_axil_arvalid,
  output logic                                  o_axil_arready,
  output logic [REG_DATA_W-1:0]                 o_axil_rdata,
  output logic [1:0]                            o_axil_rresp,
  output logic                                  o_axil_rvalid,
  input  logic                                  i_axil_rready,

  // AXI4 master to system memory
  output logic [AXI_ID_W-1:0]                   o_axi_awid,
  output logic [AXI_ADDR_W-1:0]                 o_axi_awaddr,
  output logic [AXI_LEN_W-1:0]                  o_axi_awlen,
  output logic [2:0]                            o_axi_awsize,
  output logic [1:0]                            o_axi_awburst,
  output logic                                  o_axi_awvalid,
  input  logic                                  i_axi_awready,
  output logic [AXI_DATA_W-1:0]                 o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]               o_axi_wstrb,
  output logic                                  o_axi_wlast,
  output logic                                  o_axi_wvalid,
  input  logic                                  i_axi_wready,
  input  logic [AXI_ID_W-1:0]                   i_axi_bid,
  input  logic [1:0]                            i_axi_bresp,
  input  logic                                  i_axi_bvalid,
  output logic                                  o_axi_bready,
  output logic [AXI_ID_W-1:0]                   o_axi_arid,
  output logic [AXI_ADDR_W-1:0]                 o_axi_araddr,
  output logic [AXI_LEN_W-1:0]                  o_axi_arlen,
  output logic [2:0]                            o_axi_arsize,
  output logic [1:0]                            o_axi_arburst,
  output logic                                  o_axi_arvalid,
  input  logic                                  i_axi_arready,
  input  logic [AXI_ID_W-1:0]                   i_axi_rid,
  input  logic [AXI_DATA_W-1:0]                 i_axi_rdata,
  input  logic [1:0]                            i_axi_rresp,
  input  logic                                  i_axi_rlast,
  input  logic                                  i_axi_rvalid,
  output logic                                  o_axi_rready,

  output logic                                  o_irq
);

endmodule
