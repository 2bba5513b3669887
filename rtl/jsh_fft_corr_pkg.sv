// FFT correlator internal types
package jsh_fft_corr_pkg;

  import jsh_pkg::*;
  import jsh_acq_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  localparam int FFT_DATA_W = 16;
  localparam logic [FFT_LOG2-1:0] FFT_SCALE = 10'h3FF;
  localparam int CELL_PAIRS = FFT_N;
  localparam int PAIR_W = FFT_LOG2;
  localparam int DOPPLER_W = ROW_W + 1;
  localparam int POWER_W = 32;
  localparam int ROW_SUM_W = POWER_W + CELL_W;
  localparam int THRESHOLD_W = ALPHA_W + ROW_SUM_W;
  localparam int CFAR_SHIFT = CELL_W + 8;
  localparam int PEAK_COUNT_W = 3;
  localparam int RECORD_WORDS = 8;
  localparam int RECORD_BYTES_LOG2 = 6;

  // Baseband gain into the forward FFT
  localparam int BB_GAIN_SHIFT = 7;

  // Product rounding; the bound holds for every bin the excision keeps
  localparam int PRODUCT_SHIFT = 6;
  localparam int PRODUCT_BOUND = 5897;
  localparam int PHASE_SHIFT = 15;

  // Bin excision: a bin is zeroed above min(E / 8, 2^18), E the block energy
  localparam int ENERGY_W = 25;
  localparam int EXCISION_SHIFT = 3;
  localparam int LIMIT_W = 19;
  localparam logic [LIMIT_W-1:0] EXCISION_CAP = LIMIT_W'(1 << 18);
  localparam int BIN_POWER_W = 2 * FFT_DATA_W;

  // Clipped outputs in the record, saturated
  localparam int RECORD_CLIPPED_W = 13;

  typedef struct packed {
    logic signed [FFT_DATA_W-1:0] re;
    logic signed [FFT_DATA_W-1:0] im;
  } cplx_t;

  // Travels with each frame through the pipeline
  typedef struct packed {
    logic code;
    logic first;
    logic last;
    logic slot_end;
    logic search_last;
    slot_idx_t slot;
    logic signed [DOPPLER_W-1:0] doppler;
  } frame_tag_t;

  typedef struct packed {
    logic [POWER_W-1:0] power;
    logic [CELL_W-1:0]  code_cell;
  } peak_t;

  // Candidates of one row, in row order, for the merge
  typedef struct packed {
    peak_t [ACQ_PEAKS-1:0] peaks;
    logic [PEAK_COUNT_W-1:0] count;
    logic [ROW_SUM_W-1:0] row_sum;
    logic signed [DOPPLER_W-1:0] doppler;
    slot_idx_t slot;
    logic slot_end;
    logic search_last;
  } row_result_t;

  typedef struct packed {
    logic valid;
    logic [POWER_W-1:0] power;
    logic [CELL_W-1:0] code_cell;
    logic signed [DOPPLER_W-1:0] doppler;
    logic [ROW_SUM_W-1:0] row_sum;
  } slot_entry_t;

  typedef struct packed {
    logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] words;
    slot_idx_t slot;
    logic search_last;
  } result_record_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
