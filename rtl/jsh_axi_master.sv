// AXI4 master shared by the capture, record and result writers and the readback
//
// Write addresses are granted one burst at a time by fixed priority (capture,
// records, results) into an output register, and each grant queues its source
// and length so that write data follows the order of the accepted addresses.
// Write responses go back to their source by BID. Reads come from one source
// and pass through an address register.
module jsh_axi_master
  import jsh_pkg::*;
#(
    parameter int ORDER_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write sources
    input  logic     [NUM_WR_SOURCES-1:0]                 i_aw_valid,
    input  axi_req_t [NUM_WR_SOURCES-1:0]                 i_aw,
    output logic     [NUM_WR_SOURCES-1:0]                 o_aw_ready,
    input  logic     [NUM_WR_SOURCES-1:0]                 i_w_valid,
    input  logic     [NUM_WR_SOURCES-1:0][AXI_DATA_W-1:0] i_w_data,
    input  logic     [NUM_WR_SOURCES-1:0]                 i_w_last,
    output logic     [NUM_WR_SOURCES-1:0]                 o_w_ready,
    output logic     [NUM_WR_SOURCES-1:0]                 o_b_valid,
    output logic     [NUM_WR_SOURCES-1:0][           1:0] o_b_resp,

    // Read source
    input  logic                      i_ar_valid,
    input  axi_req_t                  i_ar,
    output logic                      o_ar_ready,
    output logic                      o_r_valid,
    output logic     [AXI_DATA_W-1:0] o_r_data,
    output logic                      o_r_last,
    output logic     [           1:0] o_r_resp,
    input  logic                      i_r_ready,

    // AXI4 master
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready
);

  localparam int SRC_W = $clog2(NUM_WR_SOURCES);
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [NUM_WR_SOURCES-1:0][AXI_ID_W-1:0] SOURCE_ID = {
    AXI_ID_ACQ_RESULT, AXI_ID_RECORD, AXI_ID_CAPTURE
  };

  typedef struct packed {
    logic [SRC_W-1:0]     src;
    logic [AXI_LEN_W-1:0] len;
  } order_t;

  // Low after every edge in reset, high from the first edge out of it
  logic enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= 1'b1;
    end
  end

  // Write address grant
  logic                             aw_valid_r;
  logic     [         AXI_ID_W-1:0] aw_id_r;
  logic     [       AXI_ADDR_W-1:0] aw_addr_r;
  logic     [        AXI_LEN_W-1:0] aw_len_r;
  logic     [            SRC_W-1:0] grant;
  logic                             grant_valid;
  logic                             aw_load;
  logic                             order_ready;
  logic                             order_valid;
  order_t                           order_in;
  order_t                           order_head;
  logic                             order_pop;
  axi_req_t                         grant_aw;
  logic     [         AXI_ID_W-1:0] grant_id;
  logic     [$clog2(ORDER_DEPTH):0] order_count;

  always_comb begin
    grant = '0;
    grant_valid = 1'b0;
    for (int src = NUM_WR_SOURCES - 1; src >= 0; src--) begin
      if (i_aw_valid[src]) begin
        grant = SRC_W'(src);
        grant_valid = 1'b1;
      end
    end
  end

  always_comb begin
    grant_aw = '0;
    grant_id = '0;
    for (int src = 0; src < NUM_WR_SOURCES; src++) begin
      if (grant == SRC_W'(src)) begin
        grant_aw = i_aw[src];
        grant_id = SOURCE_ID[src];
      end
    end
  end

  assign aw_load = enable_r && grant_valid && order_ready && (!aw_valid_r || i_axi_awready);

  always_comb begin
    o_aw_ready = '0;
    if (aw_load) begin
      o_aw_ready[grant] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_id_r <= '0;
      aw_addr_r <= '0;
      aw_len_r <= '0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
      aw_id_r <= grant_id;
      aw_addr_r <= grant_aw.addr;
      aw_len_r <= grant_aw.len;
    end else if (i_axi_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  // Valid and ready outputs come from flops on the synchronous reset and are
  // not gated with the reset port, so no path runs from it to an output
  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid = aw_id_r;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = SIZE_8_BYTES;
  assign o_axi_awburst = BURST_INCR;

  // Write data order
  assign order_in = '{src: grant, len: grant_aw.len};

  jsh_sync_fifo #(
      .DEPTH  (ORDER_DEPTH),
      .WIDTH  ($bits(order_t)),
      .USE_RAM(0)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .i_data (order_in),
      .o_ready(order_ready),
      .o_valid(order_valid),
      .o_data (order_head),
      .i_ready(order_pop),
      .o_count(order_count)
  );

  // Write data register
  logic                  w_valid_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic                  w_last_r;
  logic [ AXI_LEN_W-1:0] beat_r;
  logic                  w_take;
  logic                  w_last_beat;
  logic                  head_w_valid;
  logic [AXI_DATA_W-1:0] head_w_data;
  logic                  head_w_last;

  always_comb begin
    head_w_valid = 1'b0;
    head_w_data  = '0;
    head_w_last  = 1'b0;
    for (int src = 0; src < NUM_WR_SOURCES; src++) begin
      if (order_head.src == SRC_W'(src)) begin
        head_w_valid = i_w_valid[src];
        head_w_data  = i_w_data[src];
        head_w_last  = i_w_last[src];
      end
    end
  end

  assign w_take = enable_r && order_valid && head_w_valid && (!w_valid_r || i_axi_wready);
  assign w_last_beat = (beat_r == order_head.len);
  assign order_pop = w_take && w_last_beat;

  always_comb begin
    o_w_ready = '0;
    if (enable_r && order_valid && (!w_valid_r || i_axi_wready)) begin
      for (int src = 0; src < NUM_WR_SOURCES; src++) begin
        o_w_ready[src] = (order_head.src == SRC_W'(src));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_data_r <= '0;
      w_last_r <= 1'b0;
      beat_r <= '0;
    end else begin
      if (w_take) begin
        w_valid_r <= 1'b1;
        w_data_r <= head_w_data;
        w_last_r <= w_last_beat;
        beat_r <= w_last_beat ? '0 : beat_r + 1'b1;
      end else if (i_axi_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  assign o_axi_wvalid = w_valid_r;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wlast  = w_last_r;
  assign o_axi_wstrb  = '1;

  // The order count is only read by an assertion
  logic unused_count;
  assign unused_count = ^order_count;

  // Write responses by ID
  assign o_axi_bready = enable_r;

  always_comb begin
    for (int src = 0; src < NUM_WR_SOURCES; src++) begin
      o_b_valid[src] = enable_r && i_axi_bvalid && (i_axi_bid == SOURCE_ID[src]);
      o_b_resp[src]  = i_axi_bresp;
    end
  end

  // Read address and data
  logic                  ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [ AXI_LEN_W-1:0] ar_len_r;

  assign o_ar_ready = enable_r && (!ar_valid_r || i_axi_arready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_addr_r  <= '0;
      ar_len_r   <= '0;
    end else if (i_ar_valid && o_ar_ready) begin
      ar_valid_r <= 1'b1;
      ar_addr_r  <= i_ar.addr;
      ar_len_r   <= i_ar.len;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid = AXI_ID_READBACK;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = SIZE_8_BYTES;
  assign o_axi_arburst = BURST_INCR;

  assign o_r_valid = enable_r && i_axi_rvalid;
  assign o_r_data = i_axi_rdata;
  assign o_r_last = i_axi_rlast;
  assign o_r_resp = i_axi_rresp;
  assign o_axi_rready = enable_r && i_r_ready;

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

  function automatic logic crosses_4k(input logic [11:0] offset, input logic [AXI_LEN_W-1:0] len);
    return (int'(offset) + (int'(len) + 1) * (AXI_DATA_W / 8)) > 4096;
  endfunction

  property p_aw_held;
    @(posedge i_clk) disable iff (!past_valid)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
        {o_axi_awid, o_axi_awaddr, o_axi_awlen}
    );
  endproperty
  a_aw_held :
  assert property (p_aw_held);

  property p_w_held;
    @(posedge i_clk) disable iff (!past_valid)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
        {o_axi_wdata, o_axi_wlast}
    );
  endproperty
  a_w_held :
  assert property (p_w_held);

  property p_ar_held;
    @(posedge i_clk) disable iff (!past_valid)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
        {o_axi_araddr, o_axi_arlen}
    );
  endproperty
  a_ar_held :
  assert property (p_ar_held);

  property p_aw_no_4k_cross;
    @(posedge i_clk) disable iff (!reset_done) o_axi_awvalid |-> !crosses_4k(
        o_axi_awaddr[11:0], o_axi_awlen
    );
  endproperty
  a_aw_no_4k_cross :
  assert property (p_aw_no_4k_cross);

  property p_ar_no_4k_cross;
    @(posedge i_clk) disable iff (!reset_done) o_axi_arvalid |-> !crosses_4k(
        o_axi_araddr[11:0], o_axi_arlen
    );
  endproperty
  a_ar_no_4k_cross :
  assert property (p_ar_no_4k_cross);

  property p_aw_aligned;
    @(posedge i_clk) disable iff (!reset_done) o_axi_awvalid |-> o_axi_awaddr[2:0] == 3'd0;
  endproperty
  a_aw_aligned :
  assert property (p_aw_aligned);

  // The source must mark its last beat where its burst length says
  property p_source_last;
    @(posedge i_clk) disable iff (!reset_done) w_take |-> head_w_last == w_last_beat;
  endproperty
  a_source_last :
  assert property (p_source_last);

  property p_source_aw_held;
    @(posedge i_clk) disable iff (!past_valid)
      i_aw_valid[grant] && !o_aw_ready[grant] |=> i_aw_valid[$past(
        grant
    )];
  endproperty
  a_source_aw_held :
  assert property (p_source_aw_held);

  property p_order_bound;
    @(posedge i_clk) disable iff (!reset_done) int'(order_count) <= ORDER_DEPTH;
  endproperty
  a_order_bound :
  assert property (p_order_bound);

  property p_known_bid;
    @(posedge i_clk) disable iff (!reset_done) i_axi_bvalid |-> $onehot(
        o_b_valid
    ) || !enable_r;
  endproperty
  a_known_bid :
  assert property (p_known_bid);

  property p_known_rid;
    @(posedge i_clk) disable iff (!reset_done) i_axi_rvalid |-> i_axi_rid == AXI_ID_READBACK;
  endproperty
  a_known_rid :
  assert property (p_known_rid);

  // Quiet from the first edge in reset up to the first edge out of it
  property p_quiet_after_reset;
    @(posedge i_clk) !i_rst_n |=> !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid && !o_axi_bready && !o_axi_rready &&
        o_aw_ready == '0 && o_w_ready == '0 && !o_ar_ready;
  endproperty
  a_quiet_after_reset :
  assert property (p_quiet_after_reset);
`endif

endmodule
