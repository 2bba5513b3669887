// Event merge of the scheduler and one lane into a four-entry FIFO
module event_merge_fv
  import jsh_pkg::*;
(
    input logic       clk,
    input logic [1:0] offer,
    input logic       head_ready
);

  localparam int SOURCES = 2;
  localparam int DEPTH = 4;
  localparam int SEQ_W = 3;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Each source offers its own sequence number in the epoch field, with its index as channel
  logic [SOURCES-1:0][SEQ_W-1:0] offered_r;
  logic [SOURCES-1:0][SEQ_W-1:0] taken_r;
  event_t [SOURCES-1:0] source_event;
  logic [SOURCES-1:0] source_ready;
  logic head_valid;
  event_t head;
  logic [$clog2(DEPTH):0] level;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_event[source] = '0;
      source_event[source].ch = ch_t'(source);
      source_event[source].epoch = EPOCH_W'(offered_r[source]);
    end
  end

  jsh_event_merge #(
      .NUM_SOURCES(SOURCES),
      .DEPTH      (DEPTH)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_src_valid(offer),
      .i_src_event(source_event),
      .o_src_ready(source_ready),
      .o_ev_valid (head_valid),
      .o_ev       (head),
      .i_ev_ready (head_ready),
      .o_level    (level)
  );

  // Sequence numbers accepted from each source and seen at the head
  logic pop;
  logic head_source;
  logic [SEQ_W-1:0] expected;
  logic [$clog2(DEPTH):0] in_flight;

  assign pop = head_valid && head_ready;
  assign head_source = head.ch[0];
  assign expected = head_source ? taken_r[1] : taken_r[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_r <= '0;
      taken_r   <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (source_ready[source]) offered_r[source] <= offered_r[source] + 1'b1;
        if (pop && int'(head_source) == source) taken_r[source] <= taken_r[source] + 1'b1;
      end
    end
  end

  always_comb begin
    in_flight = '0;
    for (int source = 0; source < SOURCES; source++) begin
      in_flight = in_flight + ($clog2(DEPTH) + 1)'(offered_r[source] - taken_r[source]);
    end
  end

  // Each source's events leave in the order they were taken, once each, and every
  // accepted event is in the FIFO until it leaves
  a_source_order :
  assert property (@(posedge clk) !rst_n || !pop || (head.ch[CH_W-1:1] == '0 &&
                   head.epoch[SEQ_W-1:0] == expected));
  a_nothing_lost :
  assert property (@(posedge clk) !rst_n || in_flight == level);

  // Lemma for the induction, next to the FIFO's own: its stages (head, skid, RAM read, RAM words)
  // hold, oldest first, each source's numbers from the one expected next at the head, and as
  // many of each as that source has in flight
  localparam int STAGES = DEPTH + 3;
  localparam int ADDR_W = $clog2(DEPTH);
  event_t stage_event[STAGES];
  logic [STAGES-1:0] stage_valid;
  logic [SOURCES-1:0][SEQ_W-1:0] next_number;
  logic stages_in_order;
  logic [ADDR_W-1:0] stage_address;

  always_comb begin
    stage_event[0] = dut.u_fifo.out_data_r;
    stage_valid[0] = dut.u_fifo.out_valid_r;
    stage_event[1] = dut.u_fifo.g_ram.skid_data_r;
    stage_valid[1] = dut.u_fifo.g_ram.skid_valid_r;
    stage_event[2] = dut.u_fifo.g_ram.u_ram.g_flops.rdata_r;
    stage_valid[2] = dut.u_fifo.g_ram.pending_r;
    for (int entry = 0; entry < DEPTH; entry++) begin
      stage_address = ADDR_W'(dut.u_fifo.g_ram.rd_addr_r + ADDR_W'(entry));
      stage_event[3+entry] = dut.u_fifo.g_ram.u_ram.g_flops.mem_r[stage_address];
      stage_valid[3+entry] = entry < int'(dut.u_fifo.g_ram.ram_count_r);
    end
    next_number = taken_r;
    stages_in_order = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_valid[stage]) begin
        if (stage_event[stage].ch[CH_W-1:1] != '0) stages_in_order = 1'b0;
        if (stage_event[stage].epoch[SEQ_W-1:0] != next_number[stage_event[stage].ch[0]])
          stages_in_order = 1'b0;
        next_number[stage_event[stage].ch[0]] = next_number[stage_event[stage].ch[0]] + 1'b1;
      end
    end
    if (next_number != offered_r) stages_in_order = 1'b0;
  end

  l_stages_in_order :
  assert property (@(posedge clk) !rst_n || stages_in_order);

  // Reachability: a full FIFO, and the third lane event leaving after scheduler events
  logic scheduler_left = 1'b0;
  always_ff @(posedge clk) if (pop && !head_source) scheduler_left <= 1'b1;

  c_full :
  cover property (@(posedge clk) rst_n && int'(level) == DEPTH);
  c_interleaved :
  cover property (@(posedge clk) rst_n && scheduler_left && pop && head_source && taken_r[1] == 3'd2);

endmodule
