// Random traffic on one jsh_ram_1r1w against a reference array
module ram_1r1w_check #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic we;
  logic re;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  jsh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic check(input logic [WIDTH-1:0] expected, input string what);
    if (rdata !== expected) begin
      o_errors++;
      $error("ram_1r1w %0dx%0d: %s reads %h, expected %h", DEPTH, WIDTH, what, rdata, expected);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] expected;
    bit expect_valid;
    int reads;
    int writes;
    int same_address;
    o_done = 1'b0;
    o_errors = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    reads = 0;
    writes = 0;
    same_address = 0;

    // Fill
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      we = 1'b1;
      waddr = ADDR_W'(index);
      wdata = random_word();
      model[index] = wdata;
    end
    @(negedge i_clk);
    we = 1'b0;

    // Random reads and writes, some to the same address in the same cycle
    for (int op = 0; op < OPS; op++) begin
      @(negedge i_clk);
      if (expect_valid) check(expected, "random read");
      re = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 2) != 0);
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      waddr = ($urandom_range(0, 3) == 0) ? raddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      if (re) begin
        expected = model[raddr];
        expect_valid = 1'b1;
        reads++;
        if (we && waddr == raddr) same_address++;
      end
      if (we) begin
        model[waddr] = wdata;
        writes++;
      end
    end
    @(negedge i_clk);
    if (expect_valid) check(expected, "last random read");
    re = 1'b0;
    we = 1'b0;

    // Read everything back
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      if (index > 0) check(model[index-1], "readback");
      re = 1'b1;
      raddr = ADDR_W'(index);
    end
    @(negedge i_clk);
    re = 1'b0;
    check(model[DEPTH-1], "last readback");
    if (reads < OPS / 2 || writes < OPS / 2 || same_address < OPS / 20) begin
      o_errors++;
      $error("ram_1r1w %0dx%0d: too little traffic", DEPTH, WIDTH);
    end
    $display(
        "ram_1r1w %0dx%0d: %0d reads, %0d writes, %0d reads of the word being written, %0d errors",
        DEPTH, WIDTH, reads, writes, same_address, o_errors);
    o_done = 1'b1;
  end

endmodule
