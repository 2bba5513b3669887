// One-read one-write RAM wrapper on one clock, one-cycle read latency
//
// A read of the address written in the same cycle returns the old word. o_rdata
// holds the word of the last read. Arrays of up to FLOP_MAX_BITS bits are
// flops, and larger ones are tiled from the PDK's 1R1W register-file macros.
module jsh_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int BITS = DEPTH * WIDTH;

  // Macro shape
  localparam int TILE_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LOW_ADDR_W = (ADDR_W < TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;

  if (BITS <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [COLUMNS*TILE_WIDTH-1:0] wdata_wide;
    logic [2**ROW_W-1:0][COLUMNS*TILE_WIDTH-1:0] rdata_rows;

    // Resized by slices, since slang flags a cast between equal widths as useless
    always_comb begin
      tile_waddr = '0;
      tile_raddr = '0;
      wdata_wide = '0;
      tile_waddr[LOW_ADDR_W-1:0] = i_waddr[LOW_ADDR_W-1:0];
      tile_raddr[LOW_ADDR_W-1:0] = i_raddr[LOW_ADDR_W-1:0];
      wdata_wide[WIDTH-1:0] = i_wdata;
    end

    if (ROWS > 1) begin : g_row
      assign wrow = ROW_W'(i_waddr >> TILE_ADDR_W);
      assign rrow = ROW_W'(i_raddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic wen;
      logic ren;
      assign wen = i_we && (wrow == ROW_W'(r));
      assign ren = i_re && (rrow == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (wen),
              .ren_in   (ren),
              .waddr_in (tile_waddr),
              .raddr_in (tile_raddr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (wen),
              .ren_in   (ren),
              .waddr_in (tile_waddr),
              .raddr_in (tile_raddr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Rows past the last macro read zero, so the output mux is never indexed
    // out of range.
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_empty_rows
      assign rdata_rows[r] = '0;
    end

    assign o_rdata = rdata_rows[rrow_r][WIDTH-1:0];

  end

  // Parameter checks
  if (DEPTH < 2) begin : g_bad_depth
    $error("jsh_ram_1r1w needs a depth of at least 2");
  end

  // Address range
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr) && (int'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr) && (int'(i_raddr) < DEPTH));

  // The enables may be X until the user's reset has been applied, so we check
  // only that they stay known once they are.
  logic enables_known;
  assign enables_known = !$isunknown({i_we, i_re});

  a_enables_known :
  assert property (@(posedge i_clk) enables_known |=> enables_known);
`endif

endmodule
