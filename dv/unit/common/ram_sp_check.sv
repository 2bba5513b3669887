// Random traffic on one jsh_ram_sp against a reference array
module ram_sp_check #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  jsh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [DEPTH-1:0] written;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    logic [WIDTH-1:0] expected;
    bit expect_known;
    bit expect_valid;
    int reads;
    int writes;
    o_done = 1'b0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    written = '0;
    expect_valid = 1'b0;
    reads = 0;
    writes = 0;

    // Fill
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(index);
      wdata = random_word();
      model[index] = wdata;
      written[index] = 1'b1;
    end
    @(negedge i_clk);
    en = 1'b0;
    we = 1'b0;

    // Random reads, writes and idle cycles; o_rdata must hold while idle
    for (int op = 0; op < OPS; op++) begin
      @(negedge i_clk);
      if (expect_valid && rdata !== expected) begin
        o_errors++;
        $error("ram_sp %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: begin
          en = 1'b0;
          we = 1'b0;
        end
        3, 4, 5, 6: begin
          en = 1'b1;
          we = 1'b0;
          addr = ADDR_W'($urandom_range(0, DEPTH - 1));
          expected = model[addr];
          expect_valid = 1'b1;
          reads++;
        end
        default: begin
          en = 1'b1;
          we = 1'b1;
          addr = ADDR_W'($urandom_range(0, DEPTH - 1));
          wdata = random_word();
          expected = model[addr];
          expect_valid = 1'b1;
          model[addr] = wdata;
          writes++;
        end
      endcase
    end
    @(negedge i_clk);
    if (expect_valid && rdata !== expected) begin
      o_errors++;
      $error("ram_sp %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    en = 1'b0;

    // Read everything back
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      if (index > 0 && rdata !== model[index-1]) begin
        o_errors++;
        $error("ram_sp %0dx%0d: word %0d reads %h, expected %h", DEPTH, WIDTH, index - 1, rdata,
               model[index-1]);
      end
      en   = 1'b1;
      we   = 1'b0;
      addr = ADDR_W'(index);
    end
    @(negedge i_clk);
    en = 1'b0;
    if (rdata !== model[DEPTH-1]) begin
      o_errors++;
      $error("ram_sp %0dx%0d: last word reads %h", DEPTH, WIDTH, rdata);
    end
    if (reads < OPS / 4 || writes < OPS / 8) begin
      o_errors++;
      $error("ram_sp %0dx%0d: too little traffic", DEPTH, WIDTH);
    end
    $display("ram_sp %0dx%0d: %0d reads, %0d writes (each checked for old data), %0d errors",
             DEPTH, WIDTH, reads, writes, o_errors);
    o_done = 1'b1;
  end

endmodule
