/* Jinsha-GNSS register map for software */
#ifndef JSH_REGS_H
#define JSH_REGS_H

/* Identification */
#define JSH_ID_VALUE 0x4A534801u

/* Windows */
#define JSH_WIN_HOST  0x0000u
#define JSH_WIN_INPUT 0x0400u
#define JSH_WIN_NCO   0x0800u
#define JSH_WIN_SCHED 0x1000u
#define JSH_WIN_LOOP  0x1800u
#define JSH_WIN_MEAS  0x1C00u
#define JSH_WIN_MTM   0x2000u
#define JSH_WIN_ACQ   0x2400u
#define JSH_WIN_CAL   0x2800u
#define JSH_WIN_CHAN  0x4000u
#define JSH_WIN_END   0x4C00u

/* Host window */
#define JSH_REG_ID         0x0000u
#define JSH_REG_BUILD      0x0004u
#define JSH_REG_IRQ_STATUS 0x0008u
#define JSH_REG_IRQ_ENABLE 0x000Cu
#define JSH_REG_REFUSAL    0x0010u
#define JSH_REG_SCRATCH    0x0014u

#define JSH_BUILD_BANDS_SHIFT       0
#define JSH_BUILD_BANDS_MASK        0x0000000Fu
#define JSH_BUILD_LANES_SHIFT       4
#define JSH_BUILD_LANES_MASK        0x000000F0u
#define JSH_BUILD_CHANNELS_SHIFT    8
#define JSH_BUILD_CHANNELS_MASK     0x0000FF00u
#define JSH_REFUSAL_CODE_SHIFT      0
#define JSH_REFUSAL_CODE_MASK       0x0000000Fu
#define JSH_REFUSAL_ADDR_SHIFT      16
#define JSH_REFUSAL_ADDR_MASK       0xFFFF0000u

/* Interrupt status and enable bits */
#define JSH_IRQ_CMD_REFUSED     0
#define JSH_IRQ_CH_ERROR_STOP   1
#define JSH_IRQ_TIMEBASE_B0     2
#define JSH_IRQ_TIMEBASE_B1     3
#define JSH_IRQ_REC_DROP        4
#define JSH_IRQ_REC_AXI_ERROR   5
#define JSH_IRQ_REC_THRESHOLD   6
#define JSH_IRQ_SYMBOL_OVERFLOW 7
#define JSH_IRQ_ACQ_DONE        8
#define JSH_IRQ_ACQ_ERROR       9
#define JSH_IRQ_CAL_DONE        10
#define JSH_IRQ_CAL_ABORT       11
#define JSH_IRQ_BIAS_COMMITTED  12
#define JSH_IRQ_NOTCH_B0        13
#define JSH_IRQ_NOTCH_B1        14
#define JSH_IRQ_BLANK_B0        15
#define JSH_IRQ_BLANK_B1        16
#define JSH_NUM_IRQ             17

/* Input window, one block per band */
#define JSH_INPUT_BAND_STRIDE 0x0100u
#define JSH_REG_IN_CTRL       0x0000u
#define JSH_REG_IN_INDEX_LO   0x0008u
#define JSH_REG_IN_INDEX_HI   0x000Cu
#define JSH_REG_IN_STATUS     0x0010u
#define JSH_REG_IN_DROPPED    0x0014u
#define JSH_REG_IN_AGC_WINDOW 0x0018u
#define JSH_REG_IN_AGC_I0     0x0020u
#define JSH_REG_IN_AGC_Q0     0x0030u
#define JSH_REG_NOTCH_GAIN      0x0040u
#define JSH_REG_NOTCH_AT_LO     0x0044u
#define JSH_REG_NOTCH_AT_HI     0x0048u
#define JSH_REG_NOTCH_COMMIT    0x004Cu
#define JSH_REG_NOTCH_STATUS    0x0050u
#define JSH_REG_NOTCH_SATURATED 0x0054u
#define JSH_NOTCH_SECTION_STRIDE 0x0020u
#define JSH_REG_NOTCH_CTRL0     0x0060u
#define JSH_REG_NOTCH_FREQ0     0x0064u
#define JSH_REG_NOTCH_W0        0x0068u
#define JSH_REG_NOTCH_PIN0      0x006Cu
#define JSH_REG_NOTCH_POUT0     0x0070u
#define JSH_REG_BLANK_CTRL      0x00A0u
#define JSH_REG_BLANK_POST      0x00A4u
#define JSH_REG_BLANK_MAXLEN    0x00A8u
#define JSH_REG_BLANK_MEAN      0x00ACu
#define JSH_REG_BLANK_LEVEL     0x00B0u
#define JSH_REG_BLANK_COUNT     0x00B4u
#define JSH_REG_BLANK_PULSES    0x00B8u
#define JSH_REG_BLANK_STATUS    0x00BCu
#define JSH_REG_NOTCH_CTRL(s)   (JSH_REG_NOTCH_CTRL0 + JSH_NOTCH_SECTION_STRIDE * (s))
#define JSH_REG_NOTCH_FREQ(s)   (JSH_REG_NOTCH_FREQ0 + JSH_NOTCH_SECTION_STRIDE * (s))
#define JSH_REG_NOTCH_W(s)      (JSH_REG_NOTCH_W0 + JSH_NOTCH_SECTION_STRIDE * (s))
#define JSH_REG_NOTCH_PIN(s)    (JSH_REG_NOTCH_PIN0 + JSH_NOTCH_SECTION_STRIDE * (s))
#define JSH_REG_NOTCH_POUT(s)   (JSH_REG_NOTCH_POUT0 + JSH_NOTCH_SECTION_STRIDE * (s))
#define JSH_IN_ADDR(band, reg) (JSH_WIN_INPUT + (band) * JSH_INPUT_BAND_STRIDE + (reg))
#define JSH_REG_IN_AGC_I(bin)  (JSH_REG_IN_AGC_I0 + 4u * (bin))
#define JSH_REG_IN_AGC_Q(bin)  (JSH_REG_IN_AGC_Q0 + 4u * (bin))

#define JSH_IN_CTRL_WIDTH_SHIFT    0
#define JSH_IN_CTRL_WIDTH_MASK     0x00000003u
#define JSH_IN_CTRL_ENC_SHIFT      2
#define JSH_IN_CTRL_ENC_MASK       0x0000000Cu
#define JSH_IN_STATUS_OVERRUN      0x00000001u
#define JSH_IN_STATUS_ADC_RESET    0x00000002u
#define JSH_IN_STATUS_TBGEN_SHIFT  8
#define JSH_IN_STATUS_TBGEN_MASK   0x0000FF00u

/* CW notch fields */
#define JSH_NOTCH_GAIN_MASK          0x00000FFFu
#define JSH_NOTCH_STATUS_PENDING     0x00000001u
#define JSH_NOTCH_STATUS_NOTCHING    0x00000002u
#define JSH_NOTCH_STATUS_BYPASS      0x00000004u
#define JSH_NOTCH_STATUS_DETECT_SHIFT 4
#define JSH_NOTCH_STATUS_DETECT_MASK 0x00000030u
#define JSH_NOTCH_CTRL_MODE_SHIFT    0
#define JSH_NOTCH_CTRL_MODE_MASK     0x00000003u
#define JSH_NOTCH_CTRL_K_SHIFT       4
#define JSH_NOTCH_CTRL_K_MASK        0x000000F0u
#define JSH_NOTCH_CTRL_M_SHIFT       8
#define JSH_NOTCH_CTRL_M_MASK        0x00001F00u
#define JSH_NOTCH_CTRL_KEEP          0x00010000u
#define JSH_NOTCH_CTRL_L_SHIFT       20
#define JSH_NOTCH_CTRL_L_MASK        0x00F00000u
#define JSH_NOTCH_CTRL_T_SHIFT       24
#define JSH_NOTCH_CTRL_T_MASK        0xFF000000u
#define JSH_NOTCH_MODE_OFF       0
#define JSH_NOTCH_MODE_FIXED     1
#define JSH_NOTCH_MODE_ADAPTIVE  2
#define JSH_NOTCH_MODE_AUTOMATIC 3

/* Pulse blanker fields */
#define JSH_BLANK_CTRL_ENABLE        0x00000001u
#define JSH_BLANK_CTRL_L_SHIFT       4
#define JSH_BLANK_CTRL_L_MASK        0x00000070u
#define JSH_BLANK_CTRL_P_SHIFT       8
#define JSH_BLANK_CTRL_P_MASK        0x00001F00u
#define JSH_BLANK_CTRL_A_SHIFT       16
#define JSH_BLANK_CTRL_A_MASK        0x001F0000u
#define JSH_BLANK_CTRL_R_SHIFT       24
#define JSH_BLANK_CTRL_R_MASK        0xFF000000u
#define JSH_BLANK_POST_MASK          0x000003FFu
#define JSH_BLANK_MAXLEN_MASK        0x0000FFFFu
#define JSH_BLANK_MEAN_FRAC_BITS     22
#define JSH_BLANK_STATUS_ENABLED     0x00000001u
#define JSH_BLANK_STATUS_DETECT      0x00000002u
#define JSH_BLANK_STATUS_FLAG        0x00000004u
#define JSH_BLANK_STATUS_RELEASED    0x00000008u

/* ADC encodings for IN_CTRL */
#define JSH_ENC_SIGN_MAG 0
#define JSH_ENC_TWOS     1
#define JSH_ENC_OFFSET   2

/* NCO window, one block per band */
#define JSH_NCO_BAND_STRIDE        0x0200u
#define JSH_REG_NCO_BASE           0x0000u
#define JSH_REG_NCO_SPACING        0x0004u
#define JSH_REG_NCO_FIRST_SLOT     0x0008u
#define JSH_REG_NCO_CHIP_RATE      0x000Cu
#define JSH_REG_NCO_BIAS_STATUS    0x0010u
#define JSH_REG_NCO_COMMIT         0x0014u
#define JSH_REG_NCO_RATIO0         0x0040u
#define JSH_REG_NCO_CODE_BIAS0     0x0080u
#define JSH_REG_NCO_CARR_BIAS0     0x00C0u
#define JSH_REG_NCO_CODE_BIAS_ACT0 0x0100u
#define JSH_REG_NCO_CARR_BIAS_ACT0 0x0140u
#define JSH_NCO_ADDR(band, reg)      (JSH_WIN_NCO + (band) * JSH_NCO_BAND_STRIDE + (reg))
#define JSH_REG_NCO_RATIO(slot)      (JSH_REG_NCO_RATIO0 + 4u * (slot))
#define JSH_REG_NCO_CODE_BIAS(slot)  (JSH_REG_NCO_CODE_BIAS0 + 4u * (slot))
#define JSH_REG_NCO_CARR_BIAS(slot)  (JSH_REG_NCO_CARR_BIAS0 + 4u * (slot))
#define JSH_REG_NCO_CODE_ACT(slot)   (JSH_REG_NCO_CODE_BIAS_ACT0 + 4u * (slot))
#define JSH_REG_NCO_CARR_ACT(slot)   (JSH_REG_NCO_CARR_BIAS_ACT0 + 4u * (slot))

#define JSH_NCO_FIRST_SLOT_MASK          0x0000001Fu
#define JSH_NCO_BIAS_STATUS_PENDING      0x00000001u
#define JSH_NCO_BIAS_STATUS_TIC_SHIFT    8
#define JSH_NCO_BIAS_STATUS_TIC_MASK     0xFFFFFF00u

/* Scheduler window: commands */
#define JSH_REG_CMD           0x0000u
#define JSH_REG_CMD_RESULT    0x0004u
#define JSH_REG_CMD_CFG       0x0008u
#define JSH_REG_CMD_BLOCK_LO  0x000Cu
#define JSH_REG_CMD_BLOCK_HI  0x0010u
#define JSH_REG_CMD_DOPPLER   0x0014u
#define JSH_REG_CMD_CODE_CORR 0x0018u
#define JSH_REG_CMD_CODE_CHIP 0x001Cu
#define JSH_REG_CMD_CODE_FRAC 0x0020u
#define JSH_REG_CMD_CARR_FRAC 0x0024u
#define JSH_REG_ACTIVE_LO     0x0030u
#define JSH_REG_ACTIVE_HI     0x0034u
#define JSH_REG_LOAD_KHZ      0x0038u
#define JSH_REG_MAX_LAG       0x003Cu
#define JSH_REG_BAND_KHZ0     0x0040u
#define JSH_REG_BAND_KHZ1     0x0044u
#define JSH_REG_CORE_KHZ      0x0048u
#define JSH_REG_UPDATE_DELAY  0x004Cu
#define JSH_SCHED_ADDR(reg)   (JSH_WIN_SCHED + (reg))

#define JSH_CMD_OP_SHIFT              0
#define JSH_CMD_OP_MASK               0x0000000Fu
#define JSH_CMD_CH_SHIFT              8
#define JSH_CMD_CH_MASK               0x00003F00u
#define JSH_CMD_RESULT_CODE_SHIFT     0
#define JSH_CMD_RESULT_CODE_MASK      0x0000000Fu
#define JSH_CMD_RESULT_OP_SHIFT       4
#define JSH_CMD_RESULT_OP_MASK        0x000000F0u
#define JSH_CMD_RESULT_CH_SHIFT       8
#define JSH_CMD_RESULT_CH_MASK        0x00003F00u
#define JSH_CMD_RESULT_GEN_SHIFT      16
#define JSH_CMD_RESULT_GEN_MASK       0x00FF0000u
#define JSH_CMD_CFG_BAND_SHIFT        0
#define JSH_CMD_CFG_BAND_MASK         0x00000001u
#define JSH_CMD_CFG_SLOT_SHIFT        4
#define JSH_CMD_CFG_SLOT_MASK         0x000000F0u
#define JSH_CMD_CFG_PROFILE_SHIFT     8
#define JSH_CMD_CFG_PROFILE_MASK      0x00000300u
#define JSH_CMD_CFG_MODE_SHIFT        12
#define JSH_CMD_CFG_MODE_MASK         0x00003000u
#define JSH_CMD_CFG_HALF_SPACING_SHIFT 16
#define JSH_CMD_CFG_HALF_SPACING_MASK 0xFFFF0000u
#define JSH_CMD_BLOCK_HI_MASK         0x000000FFu
#define JSH_CMD_CODE_CHIP_MASK        0x000001FFu
#define JSH_UPDATE_DELAY_MASK         0x0000000Fu

/* Command operations */
#define JSH_OP_NONE   0
#define JSH_OP_START  1
#define JSH_OP_STOP   2
#define JSH_OP_UPDATE 3

/* Channel modes */
#define JSH_MODE_CLOSED 0
#define JSH_MODE_OPEN   1
#define JSH_MODE_CAL    2

/* Command and refusal results */
#define JSH_CMD_OK              0
#define JSH_CMD_CONFIG_REJECTED 1
#define JSH_CMD_START_LATE      2
#define JSH_CMD_STOP_LATE       3
#define JSH_CMD_BUSY            4
#define JSH_CMD_WRITE_LOCKED    5
#define JSH_CMD_UPDATE_LATE     6
#define JSH_CMD_COMMIT_LATE     7
#define JSH_CMD_BAD_ARG         8
#define JSH_CMD_NOT_ACTIVE      9
#define JSH_CMD_RATE_MISMATCH   10

/* Loop window */
#define JSH_LOOP_PROFILE_STRIDE 0x0040u
#define JSH_REG_LOOP_PROFILE0   0x0000u
#define JSH_REG_LOOP_CN0_LOST   0x0100u
#define JSH_REG_LOOP_LOST_MS    0x0104u
#define JSH_REG_LOOP_PLOCK      0x0108u
#define JSH_REG_LOOP_CAL_BAND   0x010Cu
#define JSH_REG_LOOP_FLOCK      0x0110u
#define JSH_LOOP_CH_STRIDE      0x0008u
#define JSH_REG_LOOP_CH0        0x0200u
#define JSH_LOOP_PROFILE_ADDR(profile, reg) \
  (JSH_WIN_LOOP + JSH_REG_LOOP_PROFILE0 + (profile) * JSH_LOOP_PROFILE_STRIDE + (reg))
#define JSH_LOOP_CH_STATE_ADDR(ch)   (JSH_WIN_LOOP + JSH_REG_LOOP_CH0 + (ch) * JSH_LOOP_CH_STRIDE)
#define JSH_LOOP_CH_DOPPLER_ADDR(ch) (JSH_LOOP_CH_STATE_ADDR(ch) + 4u)

/* Meander window */
#define JSH_REG_MTM_SYNC          0x0000u
#define JSH_REG_MTM_PATTERN       0x0004u
#define JSH_REG_MTM_MARK          0x0008u
#define JSH_REG_MTM_COH           0x000Cu
#define JSH_REG_MTM_FIFO          0x0010u
#define JSH_REG_MTM_FIFO_STATUS   0x0014u
#define JSH_MTM_CH_STRIDE         0x0004u
#define JSH_REG_MTM_CH0           0x0100u
#define JSH_MTM_CH_ADDR(ch)       (JSH_WIN_MTM + JSH_REG_MTM_CH0 + (ch) * JSH_MTM_CH_STRIDE)
#define JSH_MTM_SYNC_MIN_SHIFT    0
#define JSH_MTM_SYNC_MIN_MASK     0x0000FFFFu
#define JSH_MTM_SYNC_MARGIN_SHIFT 16
#define JSH_MTM_SYNC_MARGIN_MASK  0x00FF0000u
#define JSH_MTM_SYNC_RATIO_SHIFT  24
#define JSH_MTM_SYNC_RATIO_MASK   0xFF000000u
#define JSH_MTM_MARK_TOL_SHIFT    0
#define JSH_MTM_MARK_TOL_MASK     0x0000001Fu
#define JSH_MTM_MARK_MISS_SHIFT   8
#define JSH_MTM_MARK_MISS_MASK    0x00000F00u
#define JSH_MTM_FIFO_INDEX_SHIFT  0
#define JSH_MTM_FIFO_INDEX_MASK   0x0000FFFFu
#define JSH_MTM_FIFO_CH_SHIFT     16
#define JSH_MTM_FIFO_CH_MASK      0x003F0000u
#define JSH_MTM_FIFO_SYMBOL_MASK  0x01000000u
#define JSH_MTM_FIFO_BIT_VALID_MASK 0x02000000u
#define JSH_MTM_FIFO_BIT_MASK     0x04000000u
#define JSH_MTM_FIFO_LOCK_MASK    0x08000000u
#define JSH_MTM_FIFO_PHASE_LOCK_MASK 0x10000000u
#define JSH_MTM_FIFO_VALID_MASK   0x80000000u
#define JSH_MTM_FIFO_LEVEL_MASK   0x000001FFu
#define JSH_MTM_FIFO_OVERFLOW_MASK 0x00010000u
#define JSH_MTM_CH_SYNC_MASK      0x00000001u
#define JSH_MTM_CH_LOCK_MASK      0x00000002u
#define JSH_MTM_CH_POLARITY_MASK  0x00000004u
#define JSH_MTM_CH_CANDIDATE_MASK 0x00000008u
#define JSH_MTM_CH_PHASE_SHIFT    4
#define JSH_MTM_CH_PHASE_MASK     0x000000F0u
#define JSH_MTM_CH_RETURNS_SHIFT  8
#define JSH_MTM_CH_RETURNS_MASK   0x00000F00u
#define JSH_MTM_CH_STRING_CAUSE_MASK 0x00001000u

/* Tracking states */
#define JSH_TRK_PULL_IN 0
#define JSH_TRK_PLL     1
#define JSH_TRK_LOST    2
#define JSH_TRK_CAL     3

/* Measurement window */
#define JSH_REG_MEAS_CTRL      0x0000u
#define JSH_REG_RING_BASE_LO   0x0004u
#define JSH_REG_RING_BASE_HI   0x0008u
#define JSH_REG_RING_SIZE      0x000Cu
#define JSH_REG_RING_WR        0x0010u
#define JSH_REG_RING_RD        0x0014u
#define JSH_REG_RING_THRESHOLD 0x0018u
#define JSH_REG_REC_DROPPED    0x001Cu
#define JSH_REG_REC_STATUS     0x0020u
#define JSH_MEAS_BAND_STRIDE   0x0020u
#define JSH_REG_TIC_PERIOD     0x0040u
#define JSH_REG_TIC_BASE_LO    0x0044u
#define JSH_REG_TIC_BASE_HI    0x0048u
#define JSH_REG_TIC_COUNT      0x004Cu
#define JSH_REG_TIC_CTRL       0x0050u
#define JSH_MEAS_ADDR(reg)          (JSH_WIN_MEAS + (reg))
#define JSH_TIC_ADDR(band, reg)     (JSH_WIN_MEAS + (band) * JSH_MEAS_BAND_STRIDE + (reg))

#define JSH_MEAS_CTRL_WRITER_EN     0x00000001u
#define JSH_MEAS_CTRL_DUMP_RECORDS  0x00000002u
#define JSH_MEAS_CTRL_STATUS_RECORDS 0x00000004u
#define JSH_REC_STATUS_STOPPED      0x00000001u
#define JSH_REC_STATUS_BRESP_SHIFT  2
#define JSH_REC_STATUS_BRESP_MASK   0x0000000Cu
#define JSH_TIC_CTRL_ENABLE         0x00000001u

/* Calibration window: command, then one block per band */
#define JSH_REG_CAL_CMD            0x0000u
#define JSH_CAL_BAND_STRIDE        0x0040u
#define JSH_REG_CAL_CHANNELS       0x0040u
#define JSH_REG_CAL_LATENCY        0x004Cu
#define JSH_REG_CAL_TIMEOUT        0x0050u
#define JSH_REG_CAL_STATUS         0x0054u
#define JSH_REG_CAL_S0_LO          0x0058u
#define JSH_REG_CAL_S0_HI          0x005Cu
#define JSH_REG_CAL_S1_LO          0x0060u
#define JSH_REG_CAL_S1_HI          0x0064u
#define JSH_REG_CAL_COMMIT_TIC     0x0068u
#define JSH_REG_CAL_BATCH_BLOCK_LO 0x006Cu
#define JSH_REG_CAL_BATCH_BLOCK_HI 0x0070u
#define JSH_REG_CAL_END_LO         0x0074u
#define JSH_REG_CAL_END_HI         0x0078u
#define JSH_REG_CAL_WINDOW         0x007Cu
#define JSH_CAL_ADDR(band, reg)     (JSH_WIN_CAL + (band) * JSH_CAL_BAND_STRIDE + (reg))

/* Calibration curves: one block per band, one word per slot index */
#define JSH_CAL_CURVE_BAND_STRIDE  0x0080u
#define JSH_CAL_CURVE_SLOT_STRIDE  0x0004u
#define JSH_REG_CAL_CURVE_C1       0x0100u
#define JSH_REG_CAL_CURVE_C3       0x0140u
#define JSH_CAL_CURVE_ADDR(band, reg, slot) \
  (JSH_WIN_CAL + (band) * JSH_CAL_CURVE_BAND_STRIDE + (reg) + (slot) * JSH_CAL_CURVE_SLOT_STRIDE)

#define JSH_CAL_CMD_OP_SHIFT           0
#define JSH_CAL_CMD_OP_MASK            0x00000003u
#define JSH_CAL_CMD_BAND_SHIFT         4
#define JSH_CAL_CMD_BAND_MASK          0x00000010u
#define JSH_CAL_CHANNELS_BASE_SHIFT    0
#define JSH_CAL_CHANNELS_BASE_MASK     0x0000003Fu
#define JSH_CAL_CHANNELS_COUNT_SHIFT   8
#define JSH_CAL_CHANNELS_COUNT_MASK    0x00000F00u
#define JSH_CAL_CHANNELS_HALF_SPACING_SHIFT 16
#define JSH_CAL_CHANNELS_HALF_SPACING_MASK  0xFFFF0000u
#define JSH_CAL_LATENCY_MASK           0x000000FFu
#define JSH_CAL_STATUS_PHASE_SHIFT     0
#define JSH_CAL_STATUS_PHASE_MASK      0x00000007u
#define JSH_CAL_STATUS_S1_SEEN_SHIFT   3
#define JSH_CAL_STATUS_S1_SEEN_MASK    0x00000008u
#define JSH_CAL_STATUS_OUTCOME_SHIFT   4
#define JSH_CAL_STATUS_OUTCOME_MASK    0x000000F0u
#define JSH_CAL_STATUS_BATCH_SHIFT     8
#define JSH_CAL_STATUS_BATCH_MASK      0x00000F00u
#define JSH_CAL_STATUS_SOLVED_SHIFT    16
#define JSH_CAL_STATUS_SOLVED_MASK     0x3FFF0000u

/* Channel window, one block per channel */
#define JSH_CHAN_STRIDE      0x0020u
#define JSH_REG_CH_STATE     0x0000u
#define JSH_REG_CH_CFG       0x0004u
#define JSH_REG_CH_BLOCK_LO  0x0008u
#define JSH_REG_CH_BLOCK_HI  0x000Cu
#define JSH_CHAN_ADDR(ch, reg) (JSH_WIN_CHAN + (ch) * JSH_CHAN_STRIDE + (reg))

#define JSH_CH_STATE_STATE_SHIFT  0
#define JSH_CH_STATE_STATE_MASK   0x00000003u
#define JSH_CH_STATE_REASON_SHIFT 4
#define JSH_CH_STATE_REASON_MASK  0x000000F0u
#define JSH_CH_STATE_GEN_SHIFT    8
#define JSH_CH_STATE_GEN_MASK     0x0000FF00u

/* Channel states */
#define JSH_CH_IDLE     0
#define JSH_CH_ACTIVE   1
#define JSH_CH_DRAINING 2

/* Stop reasons */
#define JSH_STOP_NONE       0
#define JSH_STOP_HOST       1
#define JSH_STOP_LOST       2
#define JSH_STOP_OVERRUN    3
#define JSH_STOP_INPUT_LOST 4
#define JSH_STOP_CAL_DONE   5
#define JSH_STOP_CAL_ABORT  6

/* Records: header word and types */
#define JSH_REC_TIC    0x01u
#define JSH_REC_MEAS   0x02u
#define JSH_REC_DUMP   0x03u
#define JSH_REC_STRING 0x04u
#define JSH_REC_STATUS 0x05u

#define JSH_REC_TIC_WORDS    6
#define JSH_REC_MEAS_WORDS   8
#define JSH_REC_DUMP_WORDS   8
#define JSH_REC_STRING_WORDS 2
#define JSH_REC_STATUS_WORDS 2

#define JSH_REC_FLAG_BAND    0
#define JSH_REC_FLAG_COASTED 1
#define JSH_REC_FLAG_START   2
#define JSH_REC_FLAG_BLANKED 2
#define JSH_REC_FLAG_NOTCH   3

#define JSH_REC_HDR_TYPE(word)   ((unsigned)(((word) >> 56) & 0xFFu))
#define JSH_REC_HDR_CH(word)     ((unsigned)(((word) >> 48) & 0xFFu))
#define JSH_REC_HDR_LEN(word)    ((unsigned)(((word) >> 44) & 0xFu))
#define JSH_REC_HDR_FLAGS(word)  ((unsigned)(((word) >> 40) & 0xFu))
#define JSH_REC_HDR_TBGEN(word)  ((unsigned)(((word) >> 32) & 0xFFu))
#define JSH_REC_HDR_SEQ(word)    ((unsigned)((word) & 0xFFFFFFFFu))

/* Acquisition window */
#define JSH_REG_ACQ_CMD          0x0000u
#define JSH_REG_ACQ_STATUS       0x0004u
#define JSH_REG_ACQ_CAP_CFG      0x0008u
#define JSH_REG_ACQ_CAP_KHZ      0x000Cu
#define JSH_REG_ACQ_CAP_START_LO 0x0010u
#define JSH_REG_ACQ_CAP_START_HI 0x0014u
#define JSH_REG_ACQ_CAP_ADDR_LO  0x0018u
#define JSH_REG_ACQ_CAP_ADDR_HI  0x001Cu
#define JSH_REG_ACQ_CAP_COUNT    0x0020u
#define JSH_REG_ACQ_SLOT_MASK    0x0024u
#define JSH_REG_ACQ_DOPPLER      0x0028u
#define JSH_REG_ACQ_NC           0x002Cu
#define JSH_REG_ACQ_CFAR         0x0030u
#define JSH_REG_ACQ_RESULT_LO    0x0034u
#define JSH_REG_ACQ_RESULT_HI    0x0038u
#define JSH_REG_ACQ_RATE         0x003Cu
#define JSH_REG_ACQ_SHIFT        0x0040u

#define JSH_ACQ_CMD_OP_SHIFT             0
#define JSH_ACQ_CMD_OP_MASK              0x00000003u
#define JSH_ACQ_STATUS_CAP_STATE_SHIFT   0
#define JSH_ACQ_STATUS_CAP_STATE_MASK    0x00000003u
#define JSH_ACQ_STATUS_CAP_DRAIN_SHIFT   2
#define JSH_ACQ_STATUS_CAP_DRAIN_MASK    0x00000004u
#define JSH_ACQ_STATUS_CAP_WAIT_SHIFT    3
#define JSH_ACQ_STATUS_CAP_WAIT_MASK     0x00000008u
#define JSH_ACQ_STATUS_CAP_CAUSE_SHIFT   4
#define JSH_ACQ_STATUS_CAP_CAUSE_MASK    0x00000070u
#define JSH_ACQ_STATUS_SRCH_STATE_SHIFT  8
#define JSH_ACQ_STATUS_SRCH_STATE_MASK   0x00000300u
#define JSH_ACQ_STATUS_SRCH_CAUSE_SHIFT  12
#define JSH_ACQ_STATUS_SRCH_CAUSE_MASK   0x00003000u
#define JSH_ACQ_STATUS_SRCH_DRAIN_SHIFT  14
#define JSH_ACQ_STATUS_SRCH_DRAIN_MASK   0x00004000u
#define JSH_ACQ_CAP_CFG_BAND_SHIFT       0
#define JSH_ACQ_CAP_CFG_BAND_MASK        0x00000001u
#define JSH_ACQ_CAP_CFG_MS_SHIFT         8
#define JSH_ACQ_CAP_CFG_MS_MASK          0x00001F00u
#define JSH_ACQ_DOPPLER_CENTRE_SHIFT     0
#define JSH_ACQ_DOPPLER_CENTRE_MASK      0x000000FFu
#define JSH_ACQ_DOPPLER_HALF_SHIFT       8
#define JSH_ACQ_DOPPLER_HALF_MASK        0x0000FF00u

/* Acquisition result record: entry e in words 2e and 2e + 1 */
#define JSH_ACQ_RES_POWER(word)          ((unsigned)((word) & 0xFFFFFFFFu))
#define JSH_ACQ_RES_CELL(word)           ((unsigned)(((word) >> 32) & 0x7FFu))
#define JSH_ACQ_RES_VALID(word)          ((unsigned)(((word) >> 47) & 0x1u))
#define JSH_ACQ_RES_DOPPLER(word)        ((int)(short)(((word) >> 48) & 0xFFFFu))
#define JSH_ACQ_RES_ROW_SUM(word)        ((word) & 0x7FFFFFFFFFFull)
#define JSH_ACQ_RES_SLOT(word)           ((unsigned)(((word) >> 43) & 0xFu))
#define JSH_ACQ_RES_COUNT(word)          ((unsigned)(((word) >> 48) & 0x7u))
#define JSH_ACQ_RES_CLIPPED(word)        ((unsigned)(((word) >> 51) & 0x1FFFu))

#endif
