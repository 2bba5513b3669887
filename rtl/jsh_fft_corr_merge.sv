// Slot merge of the FFT correlator. Row candidates are merged one at a time
// into the slot's list of four: a candidate near a stronger or equal entry is
// dropped, otherwise it removes the weaker entries near it and takes its place
// by power. After the last row of a slot the list becomes a result record.
module jsh_fft_corr_merge
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_clear,
    input  logic           i_row_valid,
    input  row_result_t    i_row,
    input  logic    [RECORD_CLIPPED_W-1:0] i_clipped,
    output logic           o_record_valid,
    output result_record_t o_record,
    input  logic           i_record_ready,
    output logic           o_idle
);

  localparam int NEAR_CELLS = 4;
  localparam int NEAR_ROWS = 2;
  localparam int DIFF_W = DOPPLER_W + 1;
  localparam int COUNT_W = PEAK_COUNT_W;

  typedef enum logic [1:0] {
    MS_IDLE,
    MS_COMPARE,
    MS_UPDATE,
    MS_RECORD
  } merge_state_t;

  merge_state_t                 state_r;
  row_result_t                  row_r;
  logic         [  COUNT_W-1:0] index_r;
  slot_entry_t  [ACQ_PEAKS-1:0] list_r;
  slot_entry_t                  cand;
  logic         [ACQ_PEAKS-1:0] near;
  logic         [ACQ_PEAKS-1:0] at_least;
  logic         [ACQ_PEAKS-1:0] near_r;
  logic         [ACQ_PEAKS-1:0] at_least_r;
  logic                         drop_r;
  slot_entry_t  [ACQ_PEAKS-1:0] merged;
  logic                         more;

  // Candidate in hand
  always_comb begin
    cand.valid = 1'b1;
    cand.power = row_r.peaks[index_r[1:0]].power;
    cand.code_cell = row_r.peaks[index_r[1:0]].code_cell;
    cand.doppler = row_r.doppler;
    cand.row_sum = row_r.row_sum;
  end

  // Nearness and order against each entry
  always_comb begin
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      logic [CELL_W-1:0] code_diff;
      logic signed [DIFF_W-1:0] row_diff;
      code_diff = cand.code_cell - list_r[e].code_cell;
      row_diff = DIFF_W'(cand.doppler) - DIFF_W'(list_r[e].doppler);
      near[e] = list_r[e].valid && ((code_diff <= CELL_W'(NEAR_CELLS)) || (code_diff >= -CELL_W'(NEAR_CELLS))) &&
          (row_diff <= DIFF_W'(NEAR_ROWS)) && (row_diff >= -DIFF_W'(NEAR_ROWS));
      at_least[e] = list_r[e].valid && (list_r[e].power >= cand.power);
    end
  end

  // New list: stronger entries, the candidate, then weaker entries not near it
  always_comb begin
    int fill;
    merged = '0;
    fill   = 0;
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      if (at_least_r[e]) begin
        merged[fill] = list_r[e];
        fill = fill + 1;
      end
    end
    if (fill < ACQ_PEAKS) begin
      merged[fill] = cand;
      fill = fill + 1;
    end
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      if (list_r[e].valid && !at_least_r[e] && !near_r[e] && (fill < ACQ_PEAKS)) begin
        merged[fill] = list_r[e];
        fill = fill + 1;
      end
    end
  end

  assign more = (index_r + 1'b1) < row_r.count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MS_IDLE;
      index_r <= '0;
      list_r  <= '0;
    end else if (i_clear) begin
      state_r <= MS_IDLE;
      index_r <= '0;
      list_r  <= '0;
    end else begin
      case (state_r)
        MS_IDLE: begin
          index_r <= '0;
          if (i_row_valid) begin
            if (i_row.count != '0) begin
              state_r <= MS_COMPARE;
            end else if (i_row.slot_end) begin
              state_r <= MS_RECORD;
            end
          end
        end
        MS_COMPARE: begin
          state_r <= MS_UPDATE;
        end
        MS_UPDATE: begin
          if (!drop_r) begin
            list_r <= merged;
          end
          index_r <= index_r + 1'b1;
          if (more) begin
            state_r <= MS_COMPARE;
          end else if (row_r.slot_end) begin
            state_r <= MS_RECORD;
          end else begin
            state_r <= MS_IDLE;
          end
        end
        MS_RECORD: begin
          if (i_record_ready) begin
            list_r  <= '0;
            state_r <= MS_IDLE;
          end
        end
        default: state_r <= MS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid && (state_r == MS_IDLE)) begin
      row_r <= i_row;
    end
    near_r <= near;
    at_least_r <= at_least;
    drop_r <= |(near & at_least);
  end

  // Result record
  logic [PEAK_COUNT_W-1:0] list_count;

  always_comb begin
    list_count = '0;
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      list_count = list_count + PEAK_COUNT_W'(list_r[e].valid);
    end
  end

  always_comb begin
    o_record.words = '0;
    for (int e = 0; e < ACQ_PEAKS; e++) begin
      if (list_r[e].valid) begin
        o_record.words[2*e][31:0] = list_r[e].power;
        o_record.words[2*e][42:32] = list_r[e].code_cell;
        o_record.words[2*e][47] = 1'b1;
        o_record.words[2*e][63:48] = 16'(list_r[e].doppler);
        o_record.words[2*e+1][42:0] = list_r[e].row_sum;
      end
      o_record.words[2*e+1][46:43] = row_r.slot;
      o_record.words[2*e+1][50:48] = list_count;
      o_record.words[2*e+1][63:51] = i_clipped;
    end
    o_record.slot = row_r.slot;
    o_record.search_last = row_r.search_last;
  end

  assign o_record_valid = (state_r == MS_RECORD);
  assign o_idle = (state_r == MS_IDLE) && !i_row_valid;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  a_row_taken :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_row_valid |-> state_r == MS_IDLE);
  a_record_held :
  assert property (@(posedge i_clk) disable iff (!past_valid || i_clear)
      o_record_valid && !i_record_ready |=> o_record_valid && $stable(
      o_record
  ));
  a_list_sorted :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      list_r[1].valid |-> list_r[0].valid && list_r[0].power >= list_r[1].power);
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_row_valid |-> i_row.count <= 3'd4);
`endif

endmodule
