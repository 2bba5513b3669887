// Random traffic with backpressure and resets on one jsh_sync_fifo
module sync_fifo_check #(
    parameter int DEPTH   = 4,
    parameter int WIDTH   = 16,
    parameter bit USE_RAM = 1'b0,
    parameter int CYCLES  = 6000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int FILL_START = CYCLES - 300 - DEPTH - 20;

  logic rst_n;
  logic in_valid;
  logic [WIDTH-1:0] in_data;
  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic out_ready;
  logic [COUNT_W-1:0] count;

  jsh_sync_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .USE_RAM(USE_RAM)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_ready(in_ready),
      .o_valid(out_valid),
      .o_data (out_data),
      .i_ready(out_ready),
      .o_count(count)
  );

  logic [WIDTH-1:0] model[$];
  string name;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic fail(input string message);
    o_errors++;
    $error("%s: %s", name, message);
  endtask

  initial begin
    bit push_pending;
    bit pop_pending;
    bit was_reset;
    logic [WIDTH-1:0] pop_data;
    int push_percent;
    int pop_percent;
    int pushes;
    int pops;
    int resets;
    int streak_pops;
    int streak_cycles;
    bit reached_full;
    int reset_cycles;

    name = $sformatf("sync_fifo %0dx%0d%s", DEPTH, WIDTH, USE_RAM ? " ram" : "");
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_pending = 1'b0;
    pop_pending = 1'b0;
    was_reset = 1'b1;
    pushes = 0;
    pops = 0;
    resets = 0;
    streak_pops = 0;
    streak_cycles = 0;
    reached_full = 1'b0;
    reset_cycles = 0;
    push_percent = 50;
    pop_percent = 50;
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // Transfers at the last edge
      if (push_pending) begin
        model.push_back(in_data);
        pushes++;
      end
      if (pop_pending) begin
        if (model.size() == 0) fail("pop from an empty FIFO");
        else if (pop_data !== model[0])
          fail($sformatf("popped %h, expected %h", pop_data, model[0]));
        else void'(model.pop_front());
        pops++;
      end

      // A reset at the last edge empties the FIFO
      if (!rst_n) begin
        model.delete();
      end

      // Outputs against the model, except for ready in the first cycle after a reset
      if (int'(count) != model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
      if (rst_n && in_ready != (model.size() < DEPTH)) fail("ready does not match the fill");
      if (model.size() == DEPTH) reached_full = 1'b1;

      // Phases: random rates, a fill, then a stretch of full throughput
      if (cycle % 500 == 0) begin
        push_percent = $urandom_range(10, 100);
        pop_percent  = $urandom_range(10, 100);
      end
      if (cycle >= FILL_START && cycle < CYCLES - 300) begin
        push_percent = 100;
        pop_percent  = 0;
      end
      if (cycle >= CYCLES - 300) begin
        push_percent = 100;
        pop_percent  = 100;
      end

      // Reset in mid-traffic for one to three cycles
      was_reset = !rst_n;
      if (cycle < FILL_START && (reset_cycles > 0 || $urandom_range(0, 399) == 0)) begin
        if (reset_cycles == 0) begin
          reset_cycles = $urandom_range(1, 3);
          resets++;
        end
        reset_cycles--;
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end

      // Producer holds its word until it is taken
      if (!in_valid || push_pending || !rst_n || was_reset) begin
        in_valid = ($urandom_range(1, 100) <= push_percent);
        in_data  = random_word();
      end
      out_ready = ($urandom_range(1, 100) <= pop_percent);

      // Both sides try in the first cycle after a reset and must be refused
      if (was_reset && rst_n) begin
        in_valid  = 1'b1;
        out_ready = 1'b1;
      end
      #1;
      if (was_reset && rst_n && (in_ready || out_valid)) begin
        fail("transfer offered in the first cycle after reset");
      end
      if (!rst_n && (in_ready || out_valid)) fail("transfer offered in reset");

      push_pending = in_valid && in_ready;
      pop_pending = out_valid && out_ready;
      pop_data = out_data;

      if (cycle >= CYCLES - 250) begin
        streak_cycles++;
        if (pop_pending) streak_pops++;
      end
    end

    if (streak_pops != streak_cycles) begin
      fail($sformatf("%0d pops in %0d cycles of full throughput", streak_pops, streak_cycles));
    end
    if (!reached_full) fail("never full");
    if (resets < 3) fail("too few resets");
    $display("%s: %0d pushes, %0d pops, %0d resets, %0d errors", name, pushes, pops, resets,
             o_errors);
    o_done = 1'b1;
  end

endmodule
