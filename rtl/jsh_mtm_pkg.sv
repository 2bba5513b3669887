// Meander and time-mark unit types and widths
package jsh_mtm_pkg;
  import jsh_pkg::*;

  localparam int NUM_PHASES = 10;
  localparam int MARK_LEN = 30;
  localparam int HIST_W = 16;
  localparam int NORM_W = 16;
  localparam int SUM_W = 32;
  localparam int SYM_INDEX_W = 16;
  localparam int MISS_W = 4;
  localparam int FILL_W = 5;
  localparam int TOL_W = 5;
  localparam int PHASE_IDX_W = 4;
  localparam int COH_W = 4;
  localparam int STRING_EPOCHS = 2000;
  localparam int WRAP_W = 3;
  localparam int UNLOCKED_LIMIT = 1000;
  localparam int UNLOCKED_W = $clog2(UNLOCKED_LIMIT + 1);
  localparam int RETURN_W = 4;
  localparam int SYM_FIFO_DEPTH = 256;
  localparam int SYM_LEVEL_W = $clog2(SYM_FIFO_DEPTH + 1);

  typedef logic [HIST_W-1:0] hist_t;
  typedef logic [PHASE_IDX_W-1:0] phase_idx_t;

  function automatic hist_t saturating_inc(input hist_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // Channel state, one RAM word per channel
  typedef struct packed {
    logic passive;
    logic [WRAP_W-1:0] wraps;
    logic epoch_high;
    logic prev_valid;
    logic signed [NORM_W-1:0] prev_i;
    logic signed [NORM_W-1:0] prev_q;
    hist_t [NUM_PHASES-1:0] hist;
    hist_t compared;
    logic sync;
    phase_idx_t phase;
    logic open;
    logic signed [SUM_W-1:0] sum;
    logic [SYM_INDEX_W-1:0] index;
    logic last_symbol;
    hist_t [1:0] viol;
    logic [MARK_LEN-1:0] shift;
    logic [FILL_W-1:0] fill;
    logic polarity;
    logic candidate;
    logic lock;
    logic [EPOCH_W-1:0] expect_epoch;
    logic [MISS_W-1:0] miss;
    logic [EPOCH_W-1:0] strings;
    logic phase_lock;
    logic [UNLOCKED_W-1:0] unlocked;
    logic [RETURN_W-1:0] returns;
    logic return_cause;
  } mtm_state_t;

  // Settings from the register window
  typedef struct packed {
    logic [15:0] sync_min;
    logic [7:0] sync_margin;
    logic [7:0] sync_ratio;
    logic [MARK_LEN-1:0] pattern;
    logic [TOL_W-1:0] tolerance;
    logic [MISS_W-1:0] miss_limit;
    logic [NUM_PROFILES-1:0][COH_W-1:0] coh;
  } mtm_cfg_t;

  // Symbol FIFO entry, as the host reads it
  typedef struct packed {
    logic valid;
    logic [1:0] zero_hi;
    logic phase_lock;
    logic lock;
    logic bit_value;
    logic bit_valid;
    logic symbol;
    logic [7-CH_W:0] zero_ch;
    ch_t ch;
    logic [SYM_INDEX_W-1:0] index;
  } sym_entry_t;

  // Per-channel status for MTM_CH
  typedef struct packed {
    logic return_cause;
    logic [RETURN_W-1:0] returns;
    phase_idx_t phase;
    logic candidate;
    logic polarity;
    logic lock;
    logic sync;
  } mtm_status_t;

endpackage
