// Single-clock FIFO with valid/ready on both sides and registered outputs
//
// The head entry always sits in an output register. Without RAM the other
// entries are flops and a push into an empty FIFO goes straight to the output
// register. With RAM (USE_RAM) the entries sit in a 1R1W RAM of DEPTH words,
// and a skid register catches the word still in flight from the RAM when the
// output stalls, which keeps one push and one pop per cycle.
module jsh_sync_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    parameter  bit USE_RAM = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_ready,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    input  logic               i_ready,
    output logic [COUNT_W-1:0] o_count
);

  logic               push;
  logic               pop;
  logic               ready_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               out_valid_r;
  logic [  WIDTH-1:0] out_data_r;

  // Both handshakes are masked by the reset itself, because the registered
  // flags still show the old state in the first cycle of a reset.
  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // Occupancy. The sums and compares come from the count alone and the
  // handshakes only pick one of them, because a push often arrives late.
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;
  logic ready_nxt;

  assign count_up   = count_r + 1'b1;
  assign count_down = count_r - 1'b1;

  always_comb begin
    if (push && !pop) begin
      count_nxt = count_up;
      ready_nxt = int'(count_up) < DEPTH;
    end else if (pop && !push) begin
      count_nxt = count_down;
      ready_nxt = int'(count_down) < DEPTH;
    end else begin
      count_nxt = count_r;
      ready_nxt = int'(count_r) < DEPTH;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ready_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      ready_r <= ready_nxt;
    end
  end

  assign o_ready = ready_r && i_rst_n;
  assign o_valid = out_valid_r && i_rst_n;
  assign o_data  = out_data_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );
`endif

  if (!USE_RAM) begin : g_flops

    localparam int STORE = DEPTH - 1;
    localparam int STORE_W = (STORE > 1) ? $clog2(STORE) : 1;
    localparam int STORE_COUNT_W = $clog2(STORE + 1);

    logic [WIDTH-1:0] store_r[STORE];
    logic [STORE_W-1:0] head_r;
    logic [STORE_W-1:0] tail_r;
    logic [STORE_COUNT_W-1:0] store_count_r;
    logic store_empty;
    logic out_load;
    logic store_pop;
    logic store_push;

    function automatic logic [STORE_W-1:0] next_index(input logic [STORE_W-1:0] index);
      return (int'(index) == STORE - 1) ? '0 : index + 1'b1;
    endfunction

    assign store_empty = (store_count_r == '0);
    assign out_load = !out_valid_r || pop;
    assign store_pop = out_load && !store_empty;
    assign store_push = push && !(out_load && store_empty);

    // Head register
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
      end else if (out_load) begin
        out_valid_r <= !store_empty || push;
      end
    end

    // Head entry, selected over constant indices so no read can pass the array end
    logic [WIDTH-1:0] store_head;

    always_comb begin
      store_head = '0;
      for (int entry = 0; entry < STORE; entry++) begin
        if (int'(head_r) == entry) begin
          store_head = store_r[entry];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (out_load) begin
        out_data_r <= store_empty ? i_data : store_head;
      end
    end

    // Entries behind the head
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r <= '0;
        tail_r <= '0;
        store_count_r <= '0;
      end else begin
        if (store_pop) begin
          head_r <= next_index(head_r);
        end
        if (store_push) begin
          tail_r <= next_index(tail_r);
        end
        store_count_r <= store_count_r + STORE_COUNT_W'(store_push) - STORE_COUNT_W'(store_pop);
      end
    end

    always_ff @(posedge i_clk) begin
      if (store_push) begin
        store_r[tail_r] <= i_data;
      end
    end

`ifndef SYNTHESIS
    a_count_sum :
    assert property (@(posedge i_clk) disable iff (!reset_done)
      int'(count_r) == int'(out_valid_r) + int'(store_count_r));
    a_store_range :
    assert property (@(posedge i_clk) disable iff (!reset_done) int'(store_count_r) <= STORE);
`endif

  end else begin : g_ram

    localparam int ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] wr_addr_r;
    logic [ADDR_W-1:0] rd_addr_r;
    logic [COUNT_W-1:0] ram_count_r;
    logic pending_r;
    logic skid_valid_r;
    logic [WIDTH-1:0] skid_data_r;
    logic [WIDTH-1:0] ram_rdata;
    logic issue;
    logic [1:0] held;

    function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
      return (int'(addr) == DEPTH - 1) ? '0 : addr + 1'b1;
    endfunction

    // A read is issued only when its word will find a free register next cycle
    // even if the output stalls then.
    assign held  = 2'(out_valid_r) + 2'(skid_valid_r) + 2'(pending_r) - 2'(pop);
    assign issue = i_rst_n && (ram_count_r != '0) && (held <= 2'd1);

    jsh_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (push),
        .i_waddr(wr_addr_r),
        .i_wdata(i_data),
        .i_re   (issue),
        .i_raddr(rd_addr_r),
        .o_rdata(ram_rdata)
    );

    // RAM pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_addr_r   <= '0;
        rd_addr_r   <= '0;
        ram_count_r <= '0;
        pending_r   <= 1'b0;
      end else begin
        if (push) begin
          wr_addr_r <= next_addr(wr_addr_r);
        end
        if (issue) begin
          rd_addr_r <= next_addr(rd_addr_r);
        end
        ram_count_r <= ram_count_r + COUNT_W'(push) - COUNT_W'(issue);
        pending_r   <= issue;
      end
    end

    // Head and skid registers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r  <= 1'b0;
        skid_valid_r <= 1'b0;
      end else begin
        if (!out_valid_r || pop) begin
          out_valid_r  <= skid_valid_r || pending_r;
          skid_valid_r <= skid_valid_r && pending_r;
        end else if (!skid_valid_r) begin
          skid_valid_r <= pending_r;
        end
      end
    end

    // The data registers take the pop without the reset mask, to keep the
    // reset off their enables. They may then move during a reset, but the
    // head is loaded again in the first cycle after it and the skid register
    // in the cycle that marks it valid.
    logic pop_data;

    assign pop_data = out_valid_r && i_ready;

    always_ff @(posedge i_clk) begin
      if (!out_valid_r || pop_data) begin
        out_data_r <= skid_valid_r ? skid_data_r : ram_rdata;
        if (skid_valid_r) begin
          skid_data_r <= ram_rdata;
        end
      end else if (!skid_valid_r) begin
        skid_data_r <= ram_rdata;
      end
    end

    // Lemmas of the event merge proof, one expression each so that the prover reads them too
`ifdef FORMAL
`define JSH_SYNC_FIFO_LEMMAS
`endif
`ifndef SYNTHESIS
`define JSH_SYNC_FIFO_LEMMAS
`endif
`ifdef JSH_SYNC_FIFO_LEMMAS
    a_ram_addresses :
    assert property (@(posedge i_clk) !i_rst_n ||
                     int'(wr_addr_r) == (int'(rd_addr_r) + int'(ram_count_r)) % DEPTH);
    a_ram_count_range :
    assert property (@(posedge i_clk) !i_rst_n || int'(ram_count_r) <= DEPTH);
    a_stage_sum :
    assert property (@(posedge i_clk) !i_rst_n || int'(count_r) == int'(out_valid_r) +
                     int'(skid_valid_r) + int'(pending_r) + int'(ram_count_r));
    a_skid_needs_head :
    assert property (@(posedge i_clk) !i_rst_n || !skid_valid_r || out_valid_r);
    a_ready_with_room :
    assert property (@(posedge i_clk) !i_rst_n || !ready_r || int'(count_r) < DEPTH);
`undef JSH_SYNC_FIFO_LEMMAS
`endif

`ifndef SYNTHESIS
    a_count_sum :
    assert property (@(posedge i_clk) disable iff (!reset_done)
      int'(count_r) == int'(out_valid_r) + int'(skid_valid_r) + int'(pending_r) + int'(ram_count_r));
    a_skid_behind_head :
    assert property (@(posedge i_clk) disable iff (!reset_done) skid_valid_r |-> out_valid_r);
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!reset_done) !(skid_valid_r && pending_r && !pop));
`endif

  end

  // Parameter checks
  if (DEPTH < 2) begin : g_bad_depth
    $error("jsh_sync_fifo needs a depth of at least 2");
  end

  // Three words can be on their way from the write port to the output register,
  // so a shallower RAM FIFO could not take a push every cycle.
  if (USE_RAM && DEPTH < 4) begin : g_bad_ram_depth
    $error("jsh_sync_fifo over RAM needs a depth of at least 4");
  end

  // Handshake and occupancy
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!reset_done) int'(count_r) <= DEPTH);
  a_ready_matches_count :
  assert property (@(posedge i_clk) disable iff (!past_valid) $past(
      i_rst_n
  ) |-> ready_r == (int'(count_r) < DEPTH));
  a_valid_matches_count :
  assert property (@(posedge i_clk) disable iff (!reset_done) out_valid_r |-> (count_r != '0));
  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_no_transfer_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready && !o_valid);
  a_no_transfer_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ready && !o_valid);
`endif

endmodule
