// Acquisition types shared by the acquisition front and the FFT correlator
package jsh_acq_pkg;

  import jsh_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  localparam int BB_W = 8;
  localparam int ACQ_MAX_MS = 20;
  localparam int ACQ_MS_W = 5;

  // Block size, shortened only by the ping-pong proof so that whole blocks fit its depth
`ifdef JSH_FV_FFT_LOG2
  localparam int FFT_LOG2 = `JSH_FV_FFT_LOG2;
  localparam int FFT_N = 2 ** FFT_LOG2;
  localparam int BB_ADDR_W = ACQ_MS_W + FFT_LOG2;
`else
  localparam int FFT_N = 1024;
  localparam int FFT_LOG2 = 10;
  localparam int BB_ADDR_W = 15;
`endif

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
  localparam int CLIPPED_W = 15;

  typedef struct packed {
    slot_idx_t slot;
    logic half;
    logic [ACQ_MS_W-1:0] num_blocks;
    logic last;
    logic [CLIPPED_W-1:0] clipped;
  } acq_slot_t;

  // Read of one 1 ms block of a buffer half, correlator to front
  typedef struct packed {
    logic half;
    logic [ACQ_MS_W-1:0] block;
    logic rotate;
  } acq_bb_req_t;

  // Acquisition front
  localparam int ACQ_LANES = 4;
  localparam int CAP_LEN_W = 20;
  localparam int CAP_KHZ_W = 16;
  localparam int ACQ_HALF_SAMPLES = ACQ_HALF_MS * FFT_N;
  localparam int MIX_W = 13;
  localparam int TAP_W = 10;
  localparam int RS_ACC_W = 32;
  localparam int SHIFT_W = 5;
  localparam int BB_MAX = 127;

  // Snapshot layout: eight sample beats and one flag beat per 64 samples
  localparam int SNAP_GROUP_BEATS = 8;
  localparam int SNAP_GROUP_SAMPLES = 64;
  localparam int SNAP_BEAT_W = CAP_LEN_W - 3 + 1;

  localparam int SNAP_GROUP_W = CAP_LEN_W - 6;

  function automatic logic [SNAP_GROUP_W-1:0] snapshot_groups(input logic [CAP_LEN_W-1:0] len);
    return SNAP_GROUP_W'((len + CAP_LEN_W'(SNAP_GROUP_SAMPLES - 1)) >> 6);
  endfunction

  function automatic logic [SNAP_BEAT_W-1:0] snapshot_beats(input logic [CAP_LEN_W-1:0] len);
    logic [SNAP_GROUP_W-1:0] groups;
    groups = snapshot_groups(len);
    return SNAP_BEAT_W'({groups, 3'b000}) + SNAP_BEAT_W'(groups);
  endfunction

  typedef enum logic [1:0] {
    CAP_IDLE = 2'd0,
    CAP_RUNNING = 2'd1,
    CAP_COMPLETE = 2'd2,
    CAP_ABORTED = 2'd3
  } cap_state_e;

  typedef enum logic [2:0] {
    CAUSE_NONE = 3'd0,
    CAUSE_FULL = 3'd1,
    CAUSE_DROPPED = 3'd2,
    CAUSE_TIMEBASE = 3'd3,
    CAUSE_WRITE_ERROR = 3'd4,
    CAUSE_HOST = 3'd5
  } cap_cause_e;

  typedef enum logic [1:0] {
    SRCH_IDLE = 2'd0,
    SRCH_RUNNING = 2'd1,
    SRCH_DONE = 2'd2,
    SRCH_ABORTED = 2'd3
  } srch_state_e;

  typedef enum logic [1:0] {
    SRCH_CAUSE_NONE = 2'd0,
    SRCH_CAUSE_WRITE = 2'd1,
    SRCH_CAUSE_READ = 2'd2
  } srch_cause_e;

  // Capture command, read from the registers when it is accepted
  typedef struct packed {
    logic [BAND_W-1:0] band;
    logic [CAP_LEN_W-1:0] len;
    sidx_t start;
    logic [AXI_ADDR_W-1:0] addr;
  } cap_cmd_t;

  // Snapshot and resampler settings of a search
  typedef struct packed {
    logic [BAND_W-1:0] band;
    logic [ACQ_MS_W-1:0] ms;
    logic [CAP_LEN_W-1:0] len;
    logic [AXI_ADDR_W-1:0] addr;
    logic [FREQ_W-1:0] rate;
    logic [SHIFT_W-1:0] shift;
  } acq_front_cfg_t;

  // Mixed sample, 13-bit I and Q
  typedef struct packed {
    logic signed [MIX_W-1:0] q;
    logic signed [MIX_W-1:0] i;
  } mix_sample_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
