// Peak logic of the FFT correlator. It watches the final sums of a row as they
// stream out of the accumulator, two cells per cycle, finds the local maxima
// along code and keeps the four largest, and adds up the row sum. After the
// last pair it closes the circle (cells 2047 and 0), applies the CFAR
// threshold and hands the row's candidates to the merge.
module jsh_fft_corr_peak
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [ALPHA_W-1:0] i_alpha,
    input  logic                      i_valid,
    input  logic        [ PAIR_W-1:0] i_pair,
    input  logic        [POWER_W-1:0] i_even,
    input  logic        [POWER_W-1:0] i_odd,
    input  logic                      i_last,
    // Only the row's identity is taken from the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_tag_t                i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_row_valid,
    output row_result_t               o_row,
    output logic                      o_idle
);

  localparam int END_STEPS = 8;
  localparam int PART_W = 8;
  localparam int PARTS = 6;
  localparam int PAIR_SUM_W = POWER_W + 1;
  localparam int PART_PRODUCT_W = PART_W + ALPHA_W;
  localparam int BYTE_PRODUCT_W = 2 * PART_W;
  localparam int PAIR_PRODUCT_W = 2 * PART_W + ALPHA_W;

  // Row-end pulse train, one bit per cycle after the last pair
  logic [END_STEPS:1] end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r <= '0;
    end else begin
      end_r <= {end_r[END_STEPS-1:1], i_valid && i_last};
    end
  end

  logic in_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_row_r <= 1'b0;
    end else if (i_valid) begin
      in_row_r <= !i_last;
    end
  end

  // Neighbour window
  logic        [  POWER_W-1:0] first_even_r;
  logic        [  POWER_W-1:0] first_odd_r;
  logic        [  POWER_W-1:0] prev_even_r;
  logic        [  POWER_W-1:0] prev_odd_r;
  logic        [   PAIR_W-1:0] prev_pair_r;
  logic signed [DOPPLER_W-1:0] doppler_r;
  slot_idx_t                   slot_r;
  logic                        slot_end_r;
  logic                        search_last_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_even_r <= i_even;
      prev_odd_r  <= i_odd;
      prev_pair_r <= i_pair;
      if (i_pair == '0) begin
        first_even_r <= i_even;
        first_odd_r  <= i_odd;
      end
      if (i_last) begin
        doppler_r <= i_tag.doppler;
        slot_r <= i_tag.slot;
        slot_end_r <= i_tag.slot_end;
        search_last_r <= i_tag.search_last;
      end
    end
  end

  // Local maxima of cells 2n - 1 and 2n; the wrap step brings back pair 0
  logic               check;
  logic [POWER_W-1:0] cur_even;
  logic [POWER_W-1:0] cur_odd;
  logic [ CELL_W-1:0] even_cell;
  logic               odd_max;
  logic               even_max;

  assign check = (i_valid && (i_pair != '0)) || end_r[1];
  assign cur_even = end_r[1] ? first_even_r : i_even;
  assign cur_odd = end_r[1] ? first_odd_r : i_odd;
  assign even_cell = {prev_pair_r + 1'b1, 1'b0};
  assign odd_max = (prev_odd_r > prev_even_r) && (prev_odd_r >= cur_even);
  assign even_max = (cur_even > prev_odd_r) && (cur_even >= cur_odd);

  logic  cand_valid_r;
  peak_t cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= check && (odd_max || even_max);
    end
  end

  always_ff @(posedge i_clk) begin
    if (odd_max) begin
      cand_r <= '{power: prev_odd_r, code_cell: even_cell - 1'b1};
    end else begin
      cand_r <= '{power: cur_even, code_cell: even_cell};
    end
  end

  // Row top four, larger power first, then lower cell. When rows follow each
  // other without a gap the next row's first candidate arrives in the cycle the
  // finished list is copied out, so that cycle inserts into an empty list.
  peak_t [ACQ_PEAKS-1:0] top_r;
  logic  [ACQ_PEAKS-1:0] top_valid_r;
  logic  [ACQ_PEAKS-1:0] live_valid;
  logic  [ACQ_PEAKS-1:0] beaten;
  peak_t [ACQ_PEAKS-1:0] final_r;
  logic  [ACQ_PEAKS-1:0] final_valid_r;

  // Entry e - 1 seen from entry e, with the candidate above entry 0
  logic  [ACQ_PEAKS-1:0] above_beaten;
  logic  [ACQ_PEAKS-1:0] above_valid;
  peak_t [ACQ_PEAKS-1:0] above_top;

  assign live_valid = end_r[3] ? '0 : top_valid_r;
  assign above_beaten = {beaten[ACQ_PEAKS-2:0], 1'b0};
  assign above_valid = {live_valid[ACQ_PEAKS-2:0], 1'b1};
  assign above_top = {top_r[ACQ_PEAKS-2:0], cand_r};

  always_comb begin
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      beaten[e] = !live_valid[e] || (cand_r.power > top_r[e].power) ||
          ((cand_r.power == top_r[e].power) && (cand_r.code_cell < top_r[e].code_cell));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_valid_r <= '0;
    end else if (cand_valid_r) begin
      for (int e = 0; e < ACQ_PEAKS; e++) begin
        if (beaten[e]) begin
          top_valid_r[e] <= above_valid[e] || !above_beaten[e];
        end else begin
          top_valid_r[e] <= live_valid[e];
        end
      end
    end else begin
      top_valid_r <= live_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_valid_r) begin
      for (int e = 0; e < ACQ_PEAKS; e++) begin
        if (beaten[e]) begin
          top_r[e] <= above_beaten[e] ? above_top[e] : cand_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_r[3]) begin
      final_r <= top_r;
      final_valid_r <= top_valid_r;
    end
  end

  // Row sum
  logic [PAIR_SUM_W-1:0] pair_sum_r;
  logic                  pair_sum_valid_r;
  logic                  pair_sum_first_r;
  logic [ ROW_SUM_W-1:0] row_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_sum_valid_r <= 1'b0;
    end else begin
      pair_sum_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_sum_r <= {1'b0, i_even} + {1'b0, i_odd};
    pair_sum_first_r <= (i_pair == '0);
    if (pair_sum_valid_r) begin
      row_sum_r <= (pair_sum_first_r ? '0 : row_sum_r) + ROW_SUM_W'(pair_sum_r);
    end
  end

  // CFAR threshold alpha x S from twelve 8 x 8 byte products, joined into six
  // 16 x 8 partial products and summed in three more stages. A 16 x 8 product
  // in one stage missed the clock, because alpha fans out to every product.
  logic [ALPHA_W-1:0] alpha_r;

  always_ff @(posedge i_clk) begin
    alpha_r <= i_alpha;
  end

  logic [PARTS*PART_W-1:0] sum_wide;
  logic [PARTS-1:0][BYTE_PRODUCT_W-1:0] byte_low_r;
  logic [PARTS-1:0][BYTE_PRODUCT_W-1:0] byte_high_r;
  logic [PARTS-1:0][PART_PRODUCT_W-1:0] part_r;
  logic [PARTS/2-1:0][PAIR_PRODUCT_W-1:0] pair_product_r;
  logic [PAIR_PRODUCT_W+2*PART_W-1:0] low_r;
  logic [PAIR_PRODUCT_W-1:0] high_r;
  logic [THRESHOLD_W-1:0] threshold_r;
  logic [ROW_SUM_W-1:0] final_sum_r;
  logic [ACQ_PEAKS-1:0] pass_r;

  assign sum_wide = (PARTS * PART_W)'(row_sum_r);

  always_ff @(posedge i_clk) begin
    if (end_r[2]) begin
      final_sum_r <= row_sum_r;
      for (int part = 0; part < PARTS; part++) begin
        byte_low_r[part]  <= sum_wide[part*PART_W+:PART_W] * alpha_r[PART_W-1:0];
        byte_high_r[part] <= sum_wide[part*PART_W+:PART_W] * alpha_r[ALPHA_W-1:PART_W];
      end
    end
    if (end_r[3]) begin
      for (int part = 0; part < PARTS; part++) begin
        part_r[part] <= PART_PRODUCT_W'(byte_low_r[part]) + {byte_high_r[part], PART_W'(0)};
      end
    end
    if (end_r[4]) begin
      for (int pair = 0; pair < PARTS / 2; pair++) begin
        pair_product_r[pair] <= PAIR_PRODUCT_W'(part_r[2*pair]) + {part_r[2*pair+1], PART_W'(0)};
      end
    end
    if (end_r[5]) begin
      low_r  <= (PAIR_PRODUCT_W + 2 * PART_W)'(pair_product_r[0]) + {pair_product_r[1], (2 * PART_W)'(0)};
      high_r <= pair_product_r[2];
    end
    if (end_r[6]) begin
      threshold_r <= THRESHOLD_W'(low_r) + THRESHOLD_W'({high_r, (4 * PART_W)'(0)});
    end
    if (end_r[7]) begin
      for (int e = 0; e < ACQ_PEAKS; e++) begin
        pass_r[e] <= final_valid_r[e] && (THRESHOLD_W'({final_r[e].power, CFAR_SHIFT'(0)}) > threshold_r);
      end
    end
  end

  // Row result
  logic [PEAK_COUNT_W-1:0] pass_count;

  always_comb begin
    pass_count = '0;
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      pass_count = pass_count + PEAK_COUNT_W'(pass_r[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_r[8]) begin
      o_row.peaks <= final_r;
      o_row.count <= pass_count;
      o_row.row_sum <= final_sum_r;
      o_row.doppler <= doppler_r;
      o_row.slot <= slot_r;
      o_row.slot_end <= slot_end_r;
      o_row.search_last <= search_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_valid <= 1'b0;
    end else begin
      o_row_valid <= end_r[8];
    end
  end

  assign o_idle = !in_row_r && !i_valid && (end_r == '0) && !o_row_valid;

`ifndef SYNTHESIS
  logic reset_done;

  // Only the reset edge itself matters to these properties
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_valid && (i_pair != '0) |-> in_row_r && (i_pair == prev_pair_r + 1'b1));
  a_row_starts_at_zero :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid && !in_row_r |-> i_pair == '0);
  a_one_candidate :
  assert property (@(posedge i_clk) disable iff (!reset_done) check |-> !(odd_max && even_max));
  a_rows_apart :
  assert property (@(posedge i_clk) disable iff (!reset_done) (end_r != '0) |-> !(i_valid && i_last));
  a_passing_prefix :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      end_r[8] |-> (pass_r == 4'b0000) || (pass_r == 4'b0001) || (pass_r == 4'b0011) ||
      (pass_r == 4'b0111) || (pass_r == 4'b1111));
`endif

endmodule
