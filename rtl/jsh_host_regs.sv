// AXI4-Lite register slave, window decode and interrupt controller
//
// We hold one write (address and data) and one read from the host, and a
// single engine serves them one at a time, the write first when both are
// ready. The host window is answered here. Every other window is forwarded as
// a held request on the internal register bus to the unit that owns it, and
// the unit's response becomes the AXI response. Unmapped addresses, missing
// bands and refused writes answer SLVERR.
module jsh_host_regs
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic [  REG_ADDR_W-1:0] i_axil_awaddr,
    input  logic                    i_axil_awvalid,
    output logic                    o_axil_awready,
    input  logic [  REG_DATA_W-1:0] i_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] i_axil_wstrb,
    input  logic                    i_axil_wvalid,
    output logic                    o_axil_wready,
    output logic [             1:0] o_axil_bresp,
    output logic                    o_axil_bvalid,
    input  logic                    i_axil_bready,
    input  logic [  REG_ADDR_W-1:0] i_axil_araddr,
    input  logic                    i_axil_arvalid,
    output logic                    o_axil_arready,
    output logic [  REG_DATA_W-1:0] o_axil_rdata,
    output logic [             1:0] o_axil_rresp,
    output logic                    o_axil_rvalid,
    input  logic                    i_axil_rready,

    // Internal register bus
    output reg_req_t [NUM_REG_UNITS-1:0] o_req,
    input  reg_rsp_t [NUM_REG_UNITS-1:0] i_rsp,

    // Interrupts
    input  logic [NUM_IRQ-1:0] i_irq_set,
    output logic               o_irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [REG_ADDR_W-1:0] INPUT_END = REG_ADDR_W'(int'(WIN_INPUT) + 2 * int'(INPUT_BAND_STRIDE));
  localparam logic [REG_ADDR_W-1:0] NCO_END = REG_ADDR_W'(int'(WIN_NCO) + 2 * int'(NCO_BAND_STRIDE));
  localparam logic [REG_ADDR_W-1:0] CHAN_END = REG_ADDR_W'(int'(WIN_CHAN) + NUM_CHANNELS * int'(CHAN_STRIDE));

  typedef struct packed {
    logic      local_host;
    logic      error;
    reg_unit_e unit;
  } decode_t;

  // Address decode
  function automatic decode_t decode(input logic [REG_ADDR_W-1:0] addr);
    decode_t result;
    result.local_host = 1'b0;
    result.error = 1'b0;
    result.unit = RU_SCHED;
    if (addr < WIN_INPUT) begin
      result.local_host = 1'b1;
    end else if (addr < INPUT_END) begin
      result.unit  = addr[8] ? RU_INPUT1 : RU_INPUT0;
      result.error = (int'(addr[8]) >= NUM_BANDS);
    end else if (addr < WIN_NCO) begin
      result.error = 1'b1;
    end else if (addr < NCO_END) begin
      result.unit  = RU_NCO;
      result.error = (int'(addr[9]) >= NUM_BANDS);
    end else if (addr < WIN_SCHED) begin
      result.error = 1'b1;
    end else if (addr < WIN_LOOP) begin
      result.unit = RU_SCHED;
    end else if (addr < WIN_MEAS) begin
      result.unit = RU_LOOP;
    end else if (addr < WIN_MTM) begin
      result.unit = RU_MEAS;
    end else if (addr < WIN_ACQ) begin
      result.unit = RU_MTM;
    end else if (addr >= WIN_ACQ && addr < WIN_CAL) begin
      result.unit = RU_ACQ;
    end else if (addr >= WIN_CAL && addr < WIN_CAL + 16'h0400) begin
      result.unit = RU_CAL;
    end else if (addr >= WIN_CHAN && addr < CHAN_END) begin
      result.unit = RU_SCHED;
    end else begin
      result.error = 1'b1;
    end
    return result;
  endfunction

  // Host side holding registers
  logic                  aw_held_r;
  logic [REG_ADDR_W-1:0] aw_addr_r;
  logic                  w_held_r;
  logic [REG_DATA_W-1:0] w_data_r;
  logic                  ar_held_r;
  logic [REG_ADDR_W-1:0] ar_addr_r;
  logic                  awready_r;
  logic                  wready_r;
  logic                  arready_r;
  logic                  bvalid_r;
  logic [           1:0] bresp_r;
  logic                  rvalid_r;
  logic [           1:0] rresp_r;
  logic [REG_DATA_W-1:0] rdata_r;

  logic                  aw_fire;
  logic                  w_fire;
  logic                  ar_fire;
  logic                  aw_held_nxt;
  logic                  w_held_nxt;
  logic                  ar_held_nxt;

  // Every handshake output comes straight from a flop on the synchronous
  // reset, so no path runs from the reset port to an output. The readies are
  // the complements of the next holding state, and read low from the first
  // edge in reset up to the first edge out of it.
  assign o_axil_awready = awready_r;
  assign o_axil_wready = wready_r;
  assign o_axil_arready = arready_r;
  assign aw_fire = i_axil_awvalid && awready_r;
  assign w_fire = i_axil_wvalid && wready_r;
  assign ar_fire = i_axil_arvalid && arready_r;

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rresp = rresp_r;
  assign o_axil_rdata = rdata_r;

  // Engine
  logic                          busy_r;
  logic                          cur_write_r;
  logic      [   REG_ADDR_W-1:0] cur_addr_r;
  reg_unit_e                     cur_unit_r;
  reg_req_t  [NUM_REG_UNITS-1:0] req_r;

  logic                          start_write;
  logic                          start_read;
  logic                          start;
  logic      [   REG_ADDR_W-1:0] start_addr;
  decode_t                       start_decode;
  reg_rsp_t                      unit_rsp;
  logic                          unit_done;

  assign start_write = !busy_r && aw_held_r && w_held_r && !bvalid_r;
  assign start_read = !busy_r && ar_held_r && !rvalid_r && !start_write;
  assign start = start_write || start_read;
  assign start_addr = start_write ? aw_addr_r : ar_addr_r;
  assign start_decode = decode(start_addr);
  assign aw_held_nxt = start_write ? 1'b0 : aw_held_r || aw_fire;
  assign w_held_nxt = start_write ? 1'b0 : w_held_r || w_fire;
  assign ar_held_nxt = start_read ? 1'b0 : ar_held_r || ar_fire;
  always_comb begin
    unit_rsp = '0;
    for (int unit = 0; unit < NUM_REG_UNITS; unit++) begin
      if (cur_unit_r == reg_unit_e'(unit)) begin
        unit_rsp = i_rsp[unit];
      end
    end
  end
  assign unit_done = busy_r && unit_rsp.valid;

  // Host window registers
  logic [   NUM_IRQ-1:0] irq_status_r;
  logic [   NUM_IRQ-1:0] irq_status_nxt;
  logic [   NUM_IRQ-1:0] irq_enable_r;
  logic [REG_DATA_W-1:0] refusal_r;
  logic [REG_DATA_W-1:0] scratch_r;
  logic                  irq_r;

  logic                  local_write;
  logic                  local_error;
  logic [REG_DATA_W-1:0] local_rdata;
  logic                  refused;

  assign local_write = start_write && start_decode.local_host;
  assign refused = unit_done && cur_write_r && unit_rsp.refused;

  always_comb begin
    local_error = 1'b0;
    local_rdata = '0;
    case (start_addr)
      REG_ID: local_rdata = JSH_ID_VALUE;
      REG_BUILD: local_rdata = {16'd0, 8'(NUM_CHANNELS), 4'(NUM_LANES), 4'(NUM_BANDS)};
      REG_IRQ_STATUS: local_rdata = REG_DATA_W'(irq_status_r);
      REG_IRQ_ENABLE: local_rdata = REG_DATA_W'(irq_enable_r);
      REG_REFUSAL: local_rdata = refusal_r;
      REG_SCRATCH: local_rdata = scratch_r;
      default: local_error = 1'b1;
    endcase
  end

  // A set in the same cycle as a clear wins
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (local_write && start_addr == REG_IRQ_STATUS) begin
      irq_status_nxt = irq_status_nxt & ~w_data_r[NUM_IRQ-1:0];
    end
    irq_status_nxt = irq_status_nxt | i_irq_set;
    if (refused) begin
      irq_status_nxt[IRQ_CMD_REFUSED] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      refusal_r <= '0;
      scratch_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r <= |(irq_status_r & irq_enable_r);
      if (local_write && start_addr == REG_IRQ_ENABLE) begin
        irq_enable_r <= w_data_r[NUM_IRQ-1:0];
      end
      if (local_write && start_addr == REG_SCRATCH) begin
        scratch_r <= w_data_r;
      end
      if (refused) begin
        refusal_r <= {cur_addr_r, 12'd0, unit_rsp.rdata[3:0]};
      end
    end
  end

  assign o_irq = irq_r;

  // Holding registers, engine and responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_held_r <= 1'b0;
      w_data_r <= '0;
      ar_held_r <= 1'b0;
      ar_addr_r <= '0;
      awready_r <= 1'b0;
      wready_r <= 1'b0;
      arready_r <= 1'b0;
      bvalid_r <= 1'b0;
      bresp_r <= RESP_OKAY;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
      busy_r <= 1'b0;
      cur_write_r <= 1'b0;
      cur_addr_r <= '0;
      cur_unit_r <= RU_INPUT0;
      req_r <= '0;
    end else begin
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      ar_held_r <= ar_held_nxt;
      awready_r <= !aw_held_nxt;
      wready_r  <= !w_held_nxt;
      arready_r <= !ar_held_nxt;
      if (aw_fire) begin
        aw_addr_r <= {i_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      end
      if (w_fire) begin
        w_data_r <= i_axil_wdata;
      end
      if (ar_fire) begin
        ar_addr_r <= {i_axil_araddr[REG_ADDR_W-1:2], 2'b00};
      end
      if (bvalid_r && i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
      if (rvalid_r && i_axil_rready) begin
        rvalid_r <= 1'b0;
      end

      // Start: answer locally or forward to the unit
      if (start) begin
        if (start_decode.local_host || start_decode.error) begin
          if (start_write) begin
            bvalid_r <= 1'b1;
            bresp_r  <= (start_decode.error || local_error) ? RESP_SLVERR : RESP_OKAY;
          end else begin
            rvalid_r <= 1'b1;
            rresp_r  <= (start_decode.error || local_error) ? RESP_SLVERR : RESP_OKAY;
            rdata_r  <= start_decode.error ? '0 : local_rdata;
          end
        end else begin
          busy_r <= 1'b1;
          cur_write_r <= start_write;
          cur_addr_r <= start_addr;
          cur_unit_r <= start_decode.unit;
          req_r[start_decode.unit].valid <= 1'b1;
          req_r[start_decode.unit].write <= start_write;
          req_r[start_decode.unit].addr <= start_addr;
          req_r[start_decode.unit].wdata <= start_write ? w_data_r : '0;
        end
      end

      // Unit response
      if (unit_done) begin
        busy_r <= 1'b0;
        req_r[cur_unit_r].valid <= 1'b0;
        if (cur_write_r) begin
          bvalid_r <= 1'b1;
          bresp_r  <= (unit_rsp.error || unit_rsp.refused) ? RESP_SLVERR : RESP_OKAY;
        end else begin
          rvalid_r <= 1'b1;
          rresp_r  <= unit_rsp.error ? RESP_SLVERR : RESP_OKAY;
          rdata_r  <= unit_rsp.error ? '0 : unit_rsp.rdata;
        end
      end
    end
  end

  assign o_req = req_r;

  // Byte strobes and the byte offset within a word are ignored
  logic unused_inputs;
  assign unused_inputs = ^{i_axil_wstrb, i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  property p_bvalid_held;
    @(posedge i_clk) disable iff (!past_valid) o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
        o_axil_bresp
    );
  endproperty
  a_bvalid_held :
  assert property (p_bvalid_held);

  property p_rvalid_held;
    @(posedge i_clk) disable iff (!past_valid)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
        o_axil_rdata
    ) && $stable(
        o_axil_rresp
    );
  endproperty
  a_rvalid_held :
  assert property (p_rvalid_held);

  logic [NUM_REG_UNITS-1:0] req_valid;
  always_comb begin
    for (int unit = 0; unit < NUM_REG_UNITS; unit++) begin
      req_valid[unit] = o_req[unit].valid;
    end
  end

  property p_one_request;
    @(posedge i_clk) disable iff (!reset_done) $onehot0(
        req_valid
    );
  endproperty
  a_one_request :
  assert property (p_one_request);

  property p_request_held;
    @(posedge i_clk) disable iff (!past_valid) busy_r && !unit_done |=> busy_r && $stable(
        o_req
    );
  endproperty
  a_request_held :
  assert property (p_request_held);

  // A unit may respond only to the request it holds
  for (genvar unit = 0; unit < NUM_REG_UNITS; unit++) begin : g_rsp_check
    property p_rsp_has_request;
      @(posedge i_clk) disable iff (!reset_done) i_rsp[unit].valid |-> o_req[unit].valid;
    endproperty
    a_rsp_has_request :
    assert property (p_rsp_has_request);
  end

  // Quiet from the first edge in reset up to the first edge out of it
  property p_quiet_after_reset_edge;
    @(posedge i_clk) !i_rst_n |=> !o_axil_awready && !o_axil_wready && !o_axil_arready &&
        !o_axil_bvalid && !o_axil_rvalid;
  endproperty
  a_quiet_after_reset_edge :
  assert property (p_quiet_after_reset_edge);

  property p_ready_follows_held;
    @(posedge i_clk) i_rst_n |=> o_axil_awready == !aw_held_r && o_axil_wready == !w_held_r &&
        o_axil_arready == !ar_held_r;
  endproperty
  a_ready_follows_held :
  assert property (p_ready_follows_held);
`endif

endmodule
