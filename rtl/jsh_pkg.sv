// Jinsha-GNSS shared types, widths, layouts and register map
package jsh_pkg;

  // The package holds the whole register map for both builds, so no design
  // reads every parameter.
  /* verilator lint_off UNUSEDPARAM */

  // Build selection
`ifdef JSH_SMALL
  localparam int NUM_BANDS = 1;
  localparam int NUM_CHANNELS = 14;
  localparam int NUM_LANES = 1;
`else
  localparam int NUM_BANDS = 2;
  localparam int NUM_CHANNELS = 48;
  localparam int NUM_LANES = 4;
`endif

  localparam int MAX_BANDS = 2;
  localparam int MAX_CHANNELS = 48;
  localparam int MAX_LANES = 4;

  // Widths
  localparam int BAND_W = 1;
  localparam int CH_W = 6;
  localparam int LANE_W = 2;
  localparam int GEN_W = 8;
  localparam int NUM_SLOTS = 14;
  localparam int SLOT_IDX_W = 4;
  localparam int SLOT_NUM_W = 5;
  localparam int PROFILE_W = 2;
  localparam int NUM_PROFILES = 4;

  localparam int SAMPLE_IDX_W = 48;
  localparam int BLOCK_SHIFT = 8;
  localparam int BLOCK_SAMPLES = 1 << BLOCK_SHIFT;
  localparam int BLOCK_W = SAMPLE_IDX_W - BLOCK_SHIFT;
  localparam int RING_SAMPLES = 4096;
  localparam int RING_BLOCKS = RING_SAMPLES / BLOCK_SAMPLES;
  localparam int SAMPLES_PER_WORD = 8;
  localparam int RING_WORDS = RING_SAMPLES / SAMPLES_PER_WORD;
  localparam int LAG_GUARD_BLOCKS = 14;
  localparam int RING_RD_LATENCY = 2;

  localparam int ADC_W = 4;
  localparam int CODE_W = 4;
  localparam int SAMPLE_W = 2 * CODE_W;
  localparam int RING_WORD_W = SAMPLES_PER_WORD * SAMPLE_W;
  localparam int DAC_W = 10;

  localparam int PHASE_W = 32;
  localparam int FREQ_W = 32;
  localparam int CHIP_IDX_W = 9;
  localparam int CODE_LEN = 511;
  localparam int LFSR_W = 9;
  localparam int EPOCH_W = 32;
  localparam int TIC_NUM_W = 32;
  localparam int HALF_SPACING_W = 16;
  localparam int ACC_W = 28;
  localparam int SINCOS_IDX_W = 6;
  localparam int SINCOS_W = 6;
  localparam int BIAS_W = 16;
  localparam int RATIO_W = 32;
  localparam int RATIO_SHIFT = 40;
  localparam int UPDATE_DELAY_W = 4;

  localparam int CN0_W = 16;
  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int REC_W = 64;

  // Canonical sample code: value = 2 * code + 1, code is 4-bit two's complement
  typedef logic signed [CODE_W-1:0] code_t;

  typedef struct packed {
    code_t q;
    code_t i;
  } sample_t;

  typedef enum logic [1:0] {
    ENC_SIGN_MAG = 2'd0,
    ENC_TWOS = 2'd1,
    ENC_OFFSET = 2'd2
  } adc_enc_e;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [SAMPLE_IDX_W-1:0] sidx_t;
  typedef logic [CH_W-1:0] ch_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  // Channel state
  typedef enum logic [1:0] {
    CH_IDLE = 2'd0,
    CH_ACTIVE = 2'd1,
    CH_DRAINING = 2'd2
  } ch_state_e;

  typedef enum logic [1:0] {
    MODE_CLOSED = 2'd0,
    MODE_OPEN = 2'd1,
    MODE_CAL = 2'd2
  } ch_mode_e;

  typedef enum logic [3:0] {
    STOP_NONE = 4'd0,
    STOP_HOST = 4'd1,
    STOP_LOST = 4'd2,
    STOP_OVERRUN = 4'd3,
    STOP_INPUT_LOST = 4'd4,
    STOP_CAL_DONE = 4'd5,
    STOP_CAL_ABORT = 4'd6
  } stop_reason_e;

  // Command results
  typedef enum logic [3:0] {
    CMD_OK = 4'd0,
    CMD_CONFIG_REJECTED = 4'd1,
    CMD_START_LATE = 4'd2,
    CMD_STOP_LATE = 4'd3,
    CMD_BUSY = 4'd4,
    CMD_WRITE_LOCKED = 4'd5,
    CMD_UPDATE_LATE = 4'd6,
    CMD_COMMIT_LATE = 4'd7,
    CMD_BAD_ARG = 4'd8,
    CMD_NOT_ACTIVE = 4'd9,
    CMD_RATE_MISMATCH = 4'd10
  } cmd_result_e;

  typedef enum logic [3:0] {
    OP_NONE   = 4'd0,
    OP_START  = 4'd1,
    OP_STOP   = 4'd2,
    OP_UPDATE = 4'd3
  } cmd_op_e;

  // Channel configuration carried by a start
  typedef struct packed {
    logic [BAND_W-1:0] band;
    slot_idx_t slot;
    logic [PROFILE_W-1:0] profile;
    ch_mode_e mode;
    logic [HALF_SPACING_W-1:0] half_spacing;
  } ch_cfg_t;

  // NCO state of one channel at a sample boundary
  typedef struct packed {
    logic [PHASE_W-1:0] carr_cycles;
    logic [PHASE_W-1:0] carr_frac;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_IDX_W-1:0] chip;
    logic [PHASE_W-1:0] code_frac;
    logic [LFSR_W-1:0] lfsr_p;
    logic [LFSR_W-1:0] lfsr_n;
  } nco_state_t;

  typedef struct packed {
    logic [FREQ_W-1:0] carr_word;
    logic [FREQ_W-1:0] code_word;
  } nco_words_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] e_i;
    logic signed [ACC_W-1:0] e_q;
    logic signed [ACC_W-1:0] p_i;
    logic signed [ACC_W-1:0] p_q;
    logic signed [ACC_W-1:0] l_i;
    logic signed [ACC_W-1:0] l_q;
    logic signed [ACC_W-1:0] n_i;
    logic signed [ACC_W-1:0] n_q;
    logic signed [ACC_W-1:0] h_i;
    logic signed [ACC_W-1:0] h_q;
  } corr_acc_t;

  // Samples and blank-flagged samples of the two half-epochs of one dump
  localparam int BLANK_COUNT_W = 16;

  typedef struct packed {
    logic [BLANK_COUNT_W-1:0] first_samples;
    logic [BLANK_COUNT_W-1:0] first_blanked;
    logic [BLANK_COUNT_W-1:0] second_samples;
    logic [BLANK_COUNT_W-1:0] second_blanked;
  } blank_counts_t;

  // Channel context, stored in the scheduler context RAM
  typedef struct packed {
    ch_cfg_t cfg;
    gen_t gen;
    nco_state_t nco;
    nco_words_t words;
    corr_acc_t acc;
    blank_counts_t blank;
  } ch_ctx_t;

  localparam int CTX_W = $bits(ch_ctx_t);

  // Events on the chain
  typedef enum logic [1:0] {
    EV_START = 2'd0,
    EV_DUMP  = 2'd1,
    EV_LATCH = 2'd2,
    EV_STOP  = 2'd3
  } ev_kind_e;

  typedef struct packed {
    logic [PHASE_W-1:0] carr_cycles;
    logic [PHASE_W-1:0] carr_frac;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_IDX_W-1:0] chip;
    logic [PHASE_W-1:0] code_frac;
    nco_words_t words;
    logic [TIC_NUM_W-1:0] tic;
  } latch_payload_t;

  localparam int PAYLOAD_W = $bits(corr_acc_t);
  localparam int LATCH_PAD_W = PAYLOAD_W - $bits(latch_payload_t);

  // Start event payload, in the low bits of the payload field
  typedef struct packed {
    logic [FREQ_W-1:0] doppler;
    logic [FREQ_W-1:0] code_corr;
    nco_words_t words;
    logic [HALF_SPACING_W-1:0] half_spacing;
  } start_payload_t;

  localparam int START_PAD_W = PAYLOAD_W - $bits(start_payload_t);

  typedef struct packed {
    ev_kind_e kind;
    ch_t ch;
    gen_t gen;
    logic [BAND_W-1:0] band;
    slot_idx_t slot;
    ch_mode_e mode;
    logic [PROFILE_W-1:0] profile;
    stop_reason_e reason;
    sidx_t sample;
    logic [EPOCH_W-1:0] epoch;
    block_t apply_block;
    blank_counts_t blank;
    logic [PAYLOAD_W-1:0] payload;
  } event_t;

  localparam int EVENT_W = $bits(event_t);

  // Scheduler to lane dispatch and lane to scheduler write-back
  typedef struct packed {
    ch_t ch;
    block_t block;
    ch_ctx_t ctx;
  } dispatch_t;

  typedef struct packed {
    ch_t ch;
    block_t block;
    ch_ctx_t ctx;
    logic abandoned;
    logic gate_arm;
    block_t gate_block;
  } writeback_t;

  // Measurement to lanes: the band's TICs the lanes may still latch, the last
  // one passed before the latest restart and the current sequence's
  typedef struct packed {
    logic valid;
    logic [TIC_NUM_W-1:0] num;
    sidx_t sample;
  } tic_view_t;

  typedef struct packed {
    tic_view_t earlier;
    tic_view_t current;
  } tic_next_t;

  // Blanked counts of the TICs a measurement unit keeps per band. One overrun
  // drops at most 65,535 samples, so it can pass 16 TICs of the shortest
  // period before their headers are built.
  localparam int BLANK_TOTAL_W = 32;
  localparam int BLANK_TICS = 16;

  // Loop processor additions
  typedef enum logic [1:0] {
    TRK_PULL_IN = 2'd0,
    TRK_PLL = 2'd1,
    TRK_LOST = 2'd2,
    TRK_CAL = 2'd3
  } trk_state_e;

  typedef struct packed {
    trk_state_e state;
    logic phase_lock;
    logic freq_lock;
    logic code_lock;
    logic coasted;
    logic blanked;
    logic [CN0_W-1:0] cn0;
    logic [FREQ_W-1:0] doppler;
    logic [3:0] coh_ms;
  } loop_ann_t;

  // Symbol-sync switch from the meander unit to the loop processor
  typedef struct packed {
    ch_t ch;
    gen_t gen;
    logic [EPOCH_W-1:0] epoch;
    logic [3:0] coh_ms;
    logic sync;
  } sym_switch_t;

  // Calibration solve of one slot, from the loop processor to the sequencer
  typedef struct packed {
    ch_t ch;
    slot_idx_t slot;
    logic [BAND_W-1:0] band;
    logic signed [BIAS_W-1:0] code_bias;
    logic signed [BIAS_W-1:0] carr_bias;
  } cal_result_t;

  // Discriminator curve coefficient of one slot, 2^-16 chip
  localparam int CAL_COEF_W = 32;
  typedef logic signed [CAL_COEF_W-1:0] cal_coef_t;

  // Meander and time-mark additions
  typedef struct packed {
    logic symbol_sync;
    logic string_lock;
    logic polarity;
    logic string_epoch;
    logic [EPOCH_W-1:0] string_epoch_count;
  } mtm_ann_t;

  typedef struct packed {
    event_t ev;
    loop_ann_t loop;
    mtm_ann_t mtm;
  } chain_event_t;

  localparam int CHAIN_EVENT_W = $bits(chain_event_t);

  // NCO update from the loop processor
  typedef struct packed {
    ch_t ch;
    gen_t gen;
    logic [BAND_W-1:0] band;
    slot_idx_t slot;
    logic [FREQ_W-1:0] doppler;
    logic [FREQ_W-1:0] code_corr;
    block_t apply_block;
    logic stop;
  } nco_update_t;

  // Word requests to the NCO bank from the scheduler and its answers
  typedef enum logic [1:0] {
    WSRC_START = 2'd0,
    WSRC_HOST  = 2'd1,
    WSRC_LOOP  = 2'd2,
    WSRC_CAL   = 2'd3
  } word_src_e;

  typedef struct packed {
    word_src_e   src;
    nco_update_t upd;
  } word_req_t;

  typedef struct packed {
    word_src_e src;
    ch_t ch;
    gen_t gen;
    nco_words_t words;
    logic [FREQ_W-1:0] doppler;
    block_t apply_block;
    logic stop;
  } word_rsp_t;

  // Slot table of one band, read by the acquisition front and the calibration units
  typedef struct packed {
    logic [FREQ_W-1:0] base;
    logic [FREQ_W-1:0] spacing;
    logic signed [SLOT_NUM_W-1:0] first_slot;
    logic [FREQ_W-1:0] chip_rate;
  } slot_cfg_t;

  // Calibration sequencer commands to the scheduler: a start with its own
  // staged fields, or a stop at a block with its reason
  typedef struct packed {
    cmd_op_e op;
    ch_t ch;
    ch_cfg_t cfg;
    block_t block;
    logic [CHIP_IDX_W-1:0] chip;
    logic [PHASE_W-1:0] code_frac;
    logic [PHASE_W-1:0] carr_frac;
    logic [FREQ_W-1:0] doppler;
    stop_reason_e reason;
  } cal_cmd_t;

  // Calibration admission query: every masked channel idle, count admitted
  typedef struct packed {
    logic [BAND_W-1:0] band;
    logic [CH_W-1:0] count;
    logic [MAX_CHANNELS-1:0] mask;
  } cal_query_t;

  // Calibration commit to the NCO bank: staged and committed in one cycle
  typedef struct packed {
    logic [BAND_W-1:0] band;
    logic [TIC_NUM_W-1:0] tic;
    logic [NUM_SLOTS-1:0][BIAS_W-1:0] code_bias;
    logic [NUM_SLOTS-1:0][BIAS_W-1:0] carr_bias;
  } cal_commit_t;

  // Bias lookup by the measurement unit
  typedef struct packed {
    logic [BAND_W-1:0] band;
    slot_idx_t slot;
    logic [TIC_NUM_W-1:0] tic;
  } bias_req_t;

  typedef struct packed {
    logic signed [BIAS_W-1:0] code_bias;
    logic signed [BIAS_W-1:0] carr_bias;
    logic [TIC_NUM_W-1:0] table_tic;
  } bias_rsp_t;

  // AXI master source ports
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } axi_req_t;

  localparam int NUM_WR_SOURCES = 3;
  localparam int WR_SRC_CAPTURE = 0;
  localparam int WR_SRC_RECORD = 1;
  localparam int WR_SRC_RESULT = 2;

  // Register bus clients
  typedef enum logic [3:0] {
    RU_INPUT0 = 4'd0,
    RU_INPUT1 = 4'd1,
    RU_NCO = 4'd2,
    RU_SCHED = 4'd3,
    RU_LOOP = 4'd4,
    RU_MEAS = 4'd5,
    RU_MTM = 4'd6,
    RU_ACQ = 4'd7,
    RU_CAL = 4'd8
  } reg_unit_e;

  localparam int NUM_REG_UNITS = 9;

  // Internal register bus, request held until its response
  typedef struct packed {
    logic valid;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } reg_req_t;

  // A unit answers a held request with one response pulse. A refused write
  // carries its command result code in rdata[3:0].
  typedef struct packed {
    logic valid;
    logic [REG_DATA_W-1:0] rdata;
    logic error;
    logic refused;
  } reg_rsp_t;

  // Record types
  localparam logic [7:0] REC_TIC = 8'h01;
  localparam logic [7:0] REC_MEAS = 8'h02;
  localparam logic [7:0] REC_DUMP = 8'h03;
  localparam logic [7:0] REC_STRING = 8'h04;
  localparam logic [7:0] REC_STATUS = 8'h05;

  localparam int REC_TIC_WORDS = 6;
  localparam int REC_MEAS_WORDS = 8;
  localparam int REC_DUMP_WORDS = 8;
  localparam int REC_STRING_WORDS = 2;
  localparam int REC_STATUS_WORDS = 2;

  typedef struct packed {
    logic [7:0]  rtype;
    logic [7:0]  ch;
    logic [3:0]  len;
    logic [3:0]  flags;
    logic [7:0]  tbgen;
    logic [31:0] seq;
  } rec_hdr_t;

  localparam int REC_FLAG_BAND = 0;
  localparam int REC_FLAG_COASTED = 1;
  localparam int REC_FLAG_START = 2;
  localparam int REC_FLAG_BLANKED = 2;
  localparam int REC_FLAG_NOTCH = 3;

  // AXI master sources
  localparam logic [AXI_ID_W-1:0] AXI_ID_CAPTURE = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RECORD = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_ACQ_RESULT = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_READBACK = 4'd3;

  // Interrupt status bits
  localparam int IRQ_CMD_REFUSED = 0;
  localparam int IRQ_CH_ERROR_STOP = 1;
  localparam int IRQ_TIMEBASE_B0 = 2;
  localparam int IRQ_TIMEBASE_B1 = 3;
  localparam int IRQ_REC_DROP = 4;
  localparam int IRQ_REC_AXI_ERROR = 5;
  localparam int IRQ_REC_THRESHOLD = 6;
  localparam int IRQ_SYMBOL_OVERFLOW = 7;
  localparam int IRQ_ACQ_DONE = 8;
  localparam int IRQ_ACQ_ERROR = 9;
  localparam int IRQ_CAL_DONE = 10;
  localparam int IRQ_CAL_ABORT = 11;
  localparam int IRQ_BIAS_COMMITTED = 12;
  localparam int IRQ_NOTCH_B0 = 13;
  localparam int IRQ_NOTCH_B1 = 14;
  localparam int IRQ_BLANK_B0 = 15;
  localparam int IRQ_BLANK_B1 = 16;
  localparam int NUM_IRQ = 17;

  // Register windows
  localparam logic [REG_ADDR_W-1:0] WIN_HOST = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] WIN_INPUT = 16'h0400;
  localparam logic [REG_ADDR_W-1:0] WIN_NCO = 16'h0800;
  localparam logic [REG_ADDR_W-1:0] WIN_SCHED = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] WIN_LOOP = 16'h1800;
  localparam logic [REG_ADDR_W-1:0] WIN_MEAS = 16'h1C00;
  localparam logic [REG_ADDR_W-1:0] WIN_MTM = 16'h2000;
  localparam logic [REG_ADDR_W-1:0] WIN_ACQ = 16'h2400;
  localparam logic [REG_ADDR_W-1:0] WIN_CAL = 16'h2800;
  localparam logic [REG_ADDR_W-1:0] WIN_CHAN = 16'h4000;
  localparam logic [REG_ADDR_W-1:0] WIN_END = 16'h4C00;

  // Host window
  localparam logic [REG_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_REFUSAL = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_SCRATCH = 16'h0014;
  localparam logic [31:0] JSH_ID_VALUE = 32'h4A53_4801;

  // Input window, per band at WIN_INPUT + band * INPUT_BAND_STRIDE
  localparam logic [REG_ADDR_W-1:0] INPUT_BAND_STRIDE = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_IN_CTRL = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_IN_INDEX_LO = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_IN_INDEX_HI = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_IN_STATUS = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_IN_DROPPED = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_IN_AGC_WINDOW = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_IN_AGC_I0 = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_IN_AGC_Q0 = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_GAIN = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_AT_LO = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_AT_HI = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_COMMIT = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_STATUS = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_SATURATED = 16'h0054;

  // Notch section registers at REG_NOTCH_CTRL0 + section * NOTCH_SECTION_STRIDE
  localparam logic [REG_ADDR_W-1:0] NOTCH_SECTION_STRIDE = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_CTRL0 = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_FREQ0 = 16'h0064;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_W0 = 16'h0068;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_PIN0 = 16'h006C;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_POUT0 = 16'h0070;

  // Pulse blanker registers in the input window
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_CTRL = 16'h00A0;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_POST = 16'h00A4;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_MAXLEN = 16'h00A8;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_MEAN = 16'h00AC;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_LEVEL = 16'h00B0;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_COUNT = 16'h00B4;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_PULSES = 16'h00B8;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_STATUS = 16'h00BC;

  // CW notch
  localparam int NOTCH_SECTIONS = 2;
  localparam int NOTCH_DATA_W = 18;
  localparam int NOTCH_FRAC_W = 8;
  localparam int NOTCH_COEF_W = 16;
  localparam int NOTCH_GRAD_W = 37;
  localparam int NOTCH_POWER_W = 43;
  localparam int NOTCH_GAIN_W = 12;
  localparam int NOTCH_SLOT_CYCLES = 4;
  localparam int NOTCH_K_MIN = 2;
  localparam int NOTCH_L_MIN = 8;
  localparam logic [NOTCH_GAIN_W-1:0] NOTCH_GAIN_RESET = 12'd256;

  typedef enum logic [1:0] {
    NOTCH_OFF = 2'd0,
    NOTCH_FIXED = 2'd1,
    NOTCH_ADAPTIVE = 2'd2,
    NOTCH_AUTOMATIC = 2'd3
  } notch_mode_e;

  // NOTCH_CTRL layout
  typedef struct packed {
    logic [7:0] threshold;
    logic [3:0] window_log2;
    logic [2:0] reserved_19_17;
    logic       keep;
    logic [2:0] reserved_15_13;
    logic [4:0] step_shift;
    logic [3:0] pole_shift;
    logic [1:0] reserved_3_2;
    notch_mode_e mode;
  } notch_ctrl_t;

  localparam notch_ctrl_t NOTCH_CTRL_RESET = '{
      threshold: 8'd128,
      window_log2: 4'd12,
      reserved_19_17: '0,
      keep: 1'b0,
      reserved_15_13: '0,
      step_shift: 5'd3,
      pole_shift: 4'd5,
      reserved_3_2: '0,
      mode: NOTCH_OFF
  };

  // Pulse blanker
  localparam int BLANK_DELAY = 32;
  localparam int BLANK_WINDOW_MAX_LOG2 = 5;
  localparam int BLANK_MEAN_W = 32;
  localparam int BLANK_MEAN_FRAC_W = 22;
  localparam int BLANK_POWER_W = 9;
  localparam int BLANK_POST_W = 10;
  localparam int BLANK_MAXLEN_W = 16;
  localparam int BLANK_L_MIN = 2;
  localparam int BLANK_L_MAX = 5;
  localparam int BLANK_A_MIN = 4;
  localparam int BLANK_A_MAX = 16;
  localparam logic [BLANK_MEAN_W-1:0] BLANK_MEAN_RESET = 32'h0200_0000;
  localparam logic [BLANK_POST_W-1:0] BLANK_POST_RESET = 10'd32;
  localparam logic [BLANK_MAXLEN_W-1:0] BLANK_MAXLEN_RESET = 16'd4096;

  // BLANK_CTRL layout
  typedef struct packed {
    logic [7:0] ratio;
    logic [2:0] reserved_23_21;
    logic [4:0] mean_shift;
    logic [2:0] reserved_15_13;
    logic [4:0] pre_blank;
    logic       reserved_7;
    logic [2:0] window_log2;
    logic [2:0] reserved_3_1;
    logic       enable;
  } blank_ctrl_t;

  localparam blank_ctrl_t BLANK_CTRL_RESET = '{
      ratio: 8'd48,
      reserved_23_21: '0,
      mean_shift: 5'd16,
      reserved_15_13: '0,
      pre_blank: 5'd15,
      reserved_7: 1'b0,
      window_log2: 3'd4,
      reserved_3_1: '0,
      enable: 1'b0
  };

  // Every blanker setting that a commit loads
  typedef struct packed {
    blank_ctrl_t ctrl;
    logic [BLANK_POST_W-1:0] post_blank;
    logic [BLANK_MAXLEN_W-1:0] max_length;
    logic [BLANK_MEAN_W-1:0] mean;
  } blank_cfg_t;

  // NCO window, per band at WIN_NCO + band * NCO_BAND_STRIDE
  localparam logic [REG_ADDR_W-1:0] NCO_BAND_STRIDE = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_BASE = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_SPACING = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_FIRST_SLOT = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_CHIP_RATE = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_BIAS_STATUS = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_COMMIT = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_RATIO0 = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_CODE_BIAS0 = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_CARR_BIAS0 = 16'h00C0;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_CODE_BIAS_ACT0 = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_NCO_CARR_BIAS_ACT0 = 16'h0140;

  // Scheduler window: command staging and result
  localparam logic [REG_ADDR_W-1:0] REG_CMD = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_RESULT = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_CFG = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_BLOCK_LO = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_BLOCK_HI = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_DOPPLER = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_CODE_CORR = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_CODE_CHIP = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_CODE_FRAC = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_CARR_FRAC = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_ACTIVE_LO = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_ACTIVE_HI = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] REG_LOAD_KHZ = 16'h0038;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_LAG = 16'h003C;
  localparam logic [REG_ADDR_W-1:0] REG_BAND_KHZ0 = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_BAND_KHZ1 = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_CORE_KHZ = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] REG_UPDATE_DELAY = 16'h004C;

  // Loop window
  localparam logic [REG_ADDR_W-1:0] LOOP_PROFILE_STRIDE = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_PROFILE0 = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_CN0_LOST = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_LOST_MS = 16'h0104;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_PLOCK = 16'h0108;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_CAL_BAND = 16'h010C;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_FLOCK = 16'h0110;
  localparam logic [REG_ADDR_W-1:0] LOOP_CH_STRIDE = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_CH0 = 16'h0200;

  // Measurement window
  localparam logic [REG_ADDR_W-1:0] REG_MEAS_CTRL = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_LO = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_HI = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_RING_SIZE = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_RING_WR = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_RING_RD = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_RING_THRESHOLD = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_REC_DROPPED = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_REC_STATUS = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] MEAS_BAND_STRIDE = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_TIC_PERIOD = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_TIC_BASE_LO = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_TIC_BASE_HI = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] REG_TIC_COUNT = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] REG_TIC_CTRL = 16'h0050;

  // Meander window
  localparam logic [REG_ADDR_W-1:0] REG_MTM_SYNC = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_MTM_PATTERN = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_MTM_MARK = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_MTM_COH = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_MTM_FIFO = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_MTM_FIFO_STATUS = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] MTM_CH_STRIDE = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_MTM_CH0 = 16'h0100;
  // Calibration window: command, then one block per band at CAL_BAND_STRIDE
  localparam logic [REG_ADDR_W-1:0] REG_CAL_CMD = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] CAL_BAND_STRIDE = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_CHANNELS = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_LATENCY = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_TIMEOUT = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_STATUS = 16'h0054;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_S0_LO = 16'h0058;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_S0_HI = 16'h005C;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_S1_LO = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_S1_HI = 16'h0064;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_COMMIT_TIC = 16'h0068;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_BATCH_BLOCK_LO = 16'h006C;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_BATCH_BLOCK_HI = 16'h0070;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_END_LO = 16'h0074;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_END_HI = 16'h0078;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_WINDOW = 16'h007C;
  // Curves: one block per band at CAL_CURVE_BAND_STRIDE, one word per slot index
  localparam logic [REG_ADDR_W-1:0] CAL_CURVE_BAND_STRIDE = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] CAL_CURVE_SLOT_STRIDE = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_CURVE_C1 = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_CAL_CURVE_C3 = 16'h0140;

  // Channel status window, per channel at WIN_CHAN + ch * CHAN_STRIDE
  localparam logic [REG_ADDR_W-1:0] CHAN_STRIDE = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_CH_STATE = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_CH_CFG = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_CH_BLOCK_LO = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_CH_BLOCK_HI = 16'h000C;

  // Acquisition window
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CMD = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_STATUS = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_CFG = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_KHZ = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_START_LO = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_START_HI = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_ADDR_LO = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_ADDR_HI = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CAP_COUNT = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_SLOT_MASK = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_DOPPLER = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_NC = 16'h002C;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CFAR = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_RESULT_LO = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_RESULT_HI = 16'h0038;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_RATE = 16'h003C;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_SHIFT = 16'h0040;

  // Helpers
  // Only the block bits of the sample index are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic block_t block_of(input sidx_t sample);
    return sample[SAMPLE_IDX_W-1:BLOCK_SHIFT];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [4:0] code_value(input code_t code);
    return {code, 1'b1};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
