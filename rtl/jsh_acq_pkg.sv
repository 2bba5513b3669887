// Acquisition types shared by the acquisition front and the FFT correlator
package jsh_acq_pkg;

  import jsh_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  localparam int BB_W = 8;
  localparam int FFT_N = 1024;
  localparam int FFT_LOG2 = 10;
  localparam int ACQ_MAX_MS = 20;
  localparam int ACQ_MS_W = 5;
  localparam int ACQ_HALF_MS = ACQ_MAX_MS / 2;
  localparam int CODE_CELLS = 2 * FFT_N;
  localparam int CELL_W = 11;
  localparam int ROW_W = 8;
  localparam int ACQ_MAX_HALF_ROWS = 80;
  localparam int ACQ_PEAKS = 4;
  localparam int ALPHA_W = 16;

  // Baseband sample after mixing and resampling, 1,024 per ms
  typedef struct packed {
    logic signed [BB_W-1:0] q;
    logic signed [BB_W-1:0] i;
  } bb_sample_t;

  // Search parameters, held by the acquisition registers for a whole search
  typedef struct packed {
    logic [NUM_SLOTS-1:0] slot_mask;
    logic signed [ROW_W-1:0] doppler_centre;
    logic [ROW_W-1:0] half_rows;
    logic [ACQ_MS_W-1:0] nc_blocks;
    logic [ALPHA_W-1:0] cfar_alpha;
    logic [AXI_ADDR_W-1:0] result_base;
  } acq_search_cfg_t;

  // One resampled slot in a baseband buffer half, front to correlator
  typedef struct packed {
    slot_idx_t slot;
    logic half;
    logic [ACQ_MS_W-1:0] num_blocks;
    logic last;
  } acq_slot_t;

  // Read of one 1 ms block of a buffer half, correlator to front
  typedef struct packed {
    logic half;
    logic [ACQ_MS_W-1:0] block;
    logic rotate;
  } acq_bb_req_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
