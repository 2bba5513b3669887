// Single-port RAM wrapper, one-cycle read latency
//
// A cycle with i_en reads the addressed word, and with i_we also writes it
// after the read, so a write cycle returns the old word. o_rdata holds the word
// of the last enabled cycle. Arrays of up to FLOP_MAX_BITS bits are flops, and
// larger ones are tiled from the PDK's single-port macros.
module jsh_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int BITS = DEPTH * WIDTH;

  // Macro shape
  localparam int SHAPE_2048X39 = 0;
  localparam int SHAPE_256X32 = 1;
  localparam int SHAPE_256X64 = 2;
  localparam int SHAPE = (DEPTH >= 2048) ? SHAPE_2048X39 : (WIDTH <= 32) ? SHAPE_256X32 : SHAPE_256X64;
  localparam int TILE_DEPTH = (SHAPE == SHAPE_2048X39) ? 2048 : 256;
  localparam int TILE_WIDTH = (SHAPE == SHAPE_2048X39) ? 39 : (SHAPE == SHAPE_256X32) ? 32 : 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LOW_ADDR_W = (ADDR_W < TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;

  if (BITS <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

    // Read first on a write
`ifndef SYNTHESIS
    logic [WIDTH-1:0] old_word_r;
    logic             wrote_r;

    always_ff @(posedge i_clk) begin
      wrote_r <= i_en && i_we;
      if (i_en && i_we) begin
        old_word_r <= mem_r[i_addr];
      end
    end

    a_read_first :
    assert property (@(posedge i_clk) wrote_r |-> o_rdata === old_word_r);
`endif

  end else begin : g_macros

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [COLUMNS*TILE_WIDTH-1:0] wdata_wide;
    logic [2**ROW_W-1:0][COLUMNS*TILE_WIDTH-1:0] rdata_rows;

    // Resized by slices, since slang flags a cast between equal widths as useless
    always_comb begin
      tile_addr = '0;
      wdata_wide = '0;
      tile_addr[LOW_ADDR_W-1:0] = i_addr[LOW_ADDR_W-1:0];
      wdata_wide[WIDTH-1:0] = i_wdata;
    end

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_r <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic ce;
      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Rows past the last macro read zero, so the output mux is never indexed
    // out of range.
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_empty_rows
      assign rdata_rows[r] = '0;
    end

    assign o_rdata = rdata_rows[row_r][WIDTH-1:0];

  end

  // Parameter checks
  if (DEPTH < 2) begin : g_bad_depth
    $error("jsh_ram_sp needs a depth of at least 2");
  end

  // Address range
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_addr) && (int'(i_addr) < DEPTH));

  // The enables may be X until the user's reset has been applied, so we check
  // only that they stay known once they are.
  logic enables_known;
  assign enables_known = !$isunknown(i_en) && (!i_en || !$isunknown(i_we));

  a_we_known :
  assert property (@(posedge i_clk) enables_known |=> enables_known);
`endif

endmodule
