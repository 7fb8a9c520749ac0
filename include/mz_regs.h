/* Musanze-EC registers */
#ifndef MZ_REGS_H
#define MZ_REGS_H

/* Global registers */
#define MZ_ID                  0x0000u
#define MZ_VERSION             0x0004u
#define MZ_CHIP_CTRL           0x0008u
#define MZ_CHIP_STATUS         0x000Cu
#define MZ_FRAME_COUNT         0x0010u
#define MZ_IRQ_SUMMARY         0x0014u
#define MZ_PAIRS               0x0018u

#define MZ_ID_VALUE            0x4D5A4543u
#define MZ_VERSION_VALUE       0x00010000u

/* CHIP_CTRL */
#define MZ_CHIP_CTRL_ROLE_SHIFT      0u
#define MZ_CHIP_CTRL_ROLE_MASK       0x00000001u
#define MZ_CHIP_CTRL_REF_PAIR_SHIFT  1u
#define MZ_CHIP_CTRL_REF_PAIR_MASK   0x00000006u
#define MZ_CHIP_CTRL_REF_AUTO_SHIFT  3u
#define MZ_CHIP_CTRL_REF_AUTO_MASK   0x00000008u
#define MZ_ROLE_MASTER               0u
#define MZ_ROLE_SLAVE                1u

/* CHIP_STATUS */
#define MZ_CHIP_STATUS_REF_IN_USE_SHIFT  0u
#define MZ_CHIP_STATUS_REF_IN_USE_MASK   0x00000003u
#define MZ_CHIP_STATUS_REF_HOLD_SHIFT    2u
#define MZ_CHIP_STATUS_REF_HOLD_MASK     0x00000004u

/* PAIRS */
#define MZ_PAIRS_NUM_PAIRS_SHIFT  0u
#define MZ_PAIRS_NUM_PAIRS_MASK   0x0000000Fu
#define MZ_PAIRS_LANES_SHIFT      8u
#define MZ_PAIRS_LANES_MASK       0x00001F00u

/* Pair windows */
#define MZ_PAIR_WINDOW             0x2000u
#define MZ_PAIR_BASE(p)            (MZ_PAIR_WINDOW * ((unsigned)(p) + 1u))
#define MZ_PAIR_REG(p, offset)     (MZ_PAIR_BASE(p) + (unsigned)(offset))

/* Pair register offsets */
#define MZ_MODE                0x000u
#define MZ_RATE                0x004u
#define MZ_PAIR_CMD            0x008u
#define MZ_COMMIT_INDEX        0x00Cu
#define MZ_STATUS              0x010u
#define MZ_IRQ_STATUS          0x014u
#define MZ_IRQ_ENABLE          0x018u
#define MZ_TX_DATA_INDEX       0x01Cu
#define MZ_RX_DATA_INDEX       0x020u
#define MZ_SEQ_CTRL            0x02Cu
#define MZ_SNAP_SEL            0x030u
#define MZ_SEQ_STATUS          0x034u
#define MZ_SEQ_COUNT           0x038u
#define MZ_CNT_TX_UNDERRUN     0x040u
#define MZ_CNT_RX_OVERRUN      0x044u
#define MZ_CNT_DAC_UNDER       0x048u
#define MZ_CNT_ADC_OVER        0x04Cu
#define MZ_CNT_ADC_UNDER       0x050u

/* Adaptive unit register offsets */
#define MZ_CNT_EC_ACC_SAT      0x058u
#define MZ_CNT_EC_COEF_SAT     0x05Cu
#define MZ_CNT_EXPORT_GOOD     0x060u
#define MZ_CNT_EXPORT_BAD      0x064u
#define MZ_CNT_SIGNAL_LOST     0x068u
#define MZ_EC_PROD_LAST        0x06Cu
#define MZ_EC_UPD_LAST         0x070u
#define MZ_EC_PROD_TOTAL       0x074u
#define MZ_EC_UPD_TOTAL        0x078u
#define MZ_EXPORT_STATUS       0x080u
#define MZ_EC_STATUS           0x084u
#define MZ_EC_CTRL             0x104u
#define MZ_NLMS_LEAK           0x108u
#define MZ_NLMS_EPS            0x10Cu
#define MZ_NLMS_MU_TRACK       0x110u
#define MZ_NLMS_MU_GEAR0       0x114u
#define MZ_NLMS_MU_GEAR1       0x118u
#define MZ_NLMS_MU_GEAR2       0x11Cu
#define MZ_NLMS_MU_GEAR3       0x120u
#define MZ_NLMS_MU_GEAR(g)     (MZ_NLMS_MU_GEAR0 + 4u * (unsigned)(g))
#define MZ_NLMS_GEAR_LEN0      0x124u
#define MZ_NLMS_GEAR_LEN1      0x128u
#define MZ_NLMS_GEAR_LEN2      0x12Cu
#define MZ_NLMS_GEAR_LEN(g)    (MZ_NLMS_GEAR_LEN0 + 4u * (unsigned)(g))
#define MZ_NLMS_P              0x130u
#define MZ_NLMS_G              0x134u
#define MZ_RX_GAIN             0x140u
#define MZ_RX_DC               0x144u
#define MZ_RX_FFE_CTRL         0x148u
#define MZ_RX_FFE_REF          0x14Cu
#define MZ_RX_DFE_CTRL         0x150u
#define MZ_RX_TIMING           0x154u
#define MZ_RX_PHASE            0x158u
#define MZ_RX_TIMING_INT       0x15Cu
#define MZ_MON_CTRL            0x180u
#define MZ_MON_PWR_D           0x184u
#define MZ_MON_PWR_R           0x188u
#define MZ_MON_PWR_E           0x18Cu
#define MZ_MON_PWR_ED          0x190u
#define MZ_MON_PM_GROWTH       0x194u
#define MZ_SEQ_QUIET           0x1C0u
#define MZ_SEQ_SEG2            0x1C4u
#define MZ_SEQ_SEG3            0x1C8u
#define MZ_SEQ_SEG4            0x1CCu
#define MZ_SEQ_SEG5            0x1D0u
#define MZ_SEQ_SEG(s)          (MZ_SEQ_SEG2 + 4u * ((unsigned)(s) - 2u))
#define MZ_SEQ_GUARD           0x1D4u
#define MZ_SEQ_EXPORT_TIMEOUT  0x1D8u
#define MZ_SEQ_SILENCE_TIMEOUT 0x1DCu
#define MZ_SEQ_ED_LEVEL        0x1E0u
#define MZ_SEQ_ERLE_MIN        0x1E4u
#define MZ_SEQ_MSE_MAX         0x1E8u
#define MZ_SEQ_LOS_METRIC      0x1ECu
#define MZ_SEQ_LOS_COUNT       0x1F0u

/* MODE */
#define MZ_MODE_MANUAL_SHIFT   0u
#define MZ_MODE_MANUAL_MASK    0x00000001u
#define MZ_MODE_STATE_SHIFT    4u
#define MZ_MODE_STATE_MASK     0x000000F0u

/* Pair states, as in MODE.STATE and STATUS.STATE */
#define MZ_STATE_IDLE          0u
#define MZ_STATE_SILENCE       1u
#define MZ_STATE_ECHO_TRAIN    2u
#define MZ_STATE_FAR_TRAIN     3u
#define MZ_STATE_DUPLEX_TRAIN  4u
#define MZ_STATE_DFE_EXPORT    5u
#define MZ_STATE_SWITCHOVER    6u
#define MZ_STATE_DATA          7u
#define MZ_STATE_FAIL          8u

/* RATE */
#define MZ_RATE_TX_BITS_SHIFT  0u
#define MZ_RATE_TX_BITS_MASK   0x00000007u
#define MZ_RATE_RX_BITS_SHIFT  8u
#define MZ_RATE_RX_BITS_MASK   0x00000700u
#define MZ_BITS_MIN            3u
#define MZ_BITS_MAX            6u

/* PAIR_CMD */
#define MZ_CMD_COMMIT          (1u << 0)
#define MZ_CMD_COMMIT_AT_INDEX (1u << 1)
#define MZ_CMD_SHP_SWAP        (1u << 2)
#define MZ_CMD_PRE_LOAD        (1u << 3)
#define MZ_CMD_CLEAR_COUNTERS  (1u << 4)
#define MZ_CMD_RESET           (1u << 5)
#define MZ_CMD_SNAP_REQ        (1u << 6)
#define MZ_CMD_SNAP_RELEASE    (1u << 7)
/* Commands a pair in reset takes without an error, and without effect */
#define MZ_CMD_IN_RESET_ALLOWED (MZ_CMD_RESET | MZ_CMD_CLEAR_COUNTERS)

/* STATUS */
#define MZ_STATUS_STATE_SHIFT    0u
#define MZ_STATUS_STATE_MASK     0x0000000Fu
#define MZ_STATUS_TX_BITS_SHIFT  4u
#define MZ_STATUS_TX_BITS_MASK   0x00000070u
#define MZ_STATUS_RX_BITS_SHIFT  8u
#define MZ_STATUS_RX_BITS_MASK   0x00000700u
#define MZ_STATUS_SHP_BANK       (1u << 12)
#define MZ_STATUS_IN_RESET       (1u << 13)
#define MZ_STATUS_SNAP_IN_FORCE  (1u << 14)
#define MZ_STATUS_DAC_STARTED    (1u << 15)
#define MZ_STATUS_ADC_STARTED    (1u << 16)
#define MZ_STATUS_TX_DATA        (1u << 17)

/* SEQ_CTRL */
#define MZ_SEQ_CTRL_ENABLE        (1u << 0)

/* SNAP_SEL */
#define MZ_SNAP_SEL_EC            (1u << 0)
#define MZ_SNAP_SEL_FFE           (1u << 1)
#define MZ_SNAP_SEL_DFE           (1u << 2)

/* SEQ_STATUS */
#define MZ_SEQ_STATUS_SEGMENT_SHIFT     0u
#define MZ_SEQ_STATUS_SEGMENT_MASK      0x0000000Fu
#define MZ_SEQ_STATUS_ONSET_WAIT        (1u << 4)
#define MZ_SEQ_STATUS_ENERGY            (1u << 5)
#define MZ_SEQ_STATUS_GUARD             (1u << 6)
#define MZ_SEQ_STATUS_RX_DATA           (1u << 7)
#define MZ_SEQ_STATUS_FAIL_CAUSE_SHIFT  8u
#define MZ_SEQ_STATUS_FAIL_CAUSE_MASK   0x00000700u
#define MZ_SEQ_STATUS_FFE_ON            (1u << 11)

/* SEQ_STATUS.FAIL_CAUSE */
#define MZ_FAIL_NONE              0u
#define MZ_FAIL_SILENCE           1u
#define MZ_FAIL_ERLE              2u
#define MZ_FAIL_MSE               3u
#define MZ_FAIL_EXPORT            4u

/* SEQ_COUNT */
#define MZ_SEQ_COUNT_MASK         0x000FFFFFu

/* EXPORT_STATUS */
#define MZ_EXPORT_STATUS_HOLD_FAR        (1u << 0)
#define MZ_EXPORT_STATUS_FAR_ACK         (1u << 1)
#define MZ_EXPORT_STATUS_FAR_MARKER      (1u << 2)
#define MZ_EXPORT_STATUS_ACK_SENT        (1u << 3)
#define MZ_EXPORT_STATUS_LOCKED          (1u << 4)
#define MZ_EXPORT_STATUS_DEFRAMER_SHIFT  5u
#define MZ_EXPORT_STATUS_DEFRAMER_MASK   0x00000060u
#define MZ_EXPORT_STATUS_FAR_BITS_SHIFT  8u
#define MZ_EXPORT_STATUS_FAR_BITS_MASK   0x00000700u
#define MZ_DEFRAMER_SEARCH               0u
#define MZ_DEFRAMER_RECEIVE              1u
#define MZ_DEFRAMER_POSITION             2u

/* EC_STATUS */
#define MZ_EC_STATUS_GEAR_SHIFT   0u
#define MZ_EC_STATUS_GEAR_MASK    0x00000003u
#define MZ_EC_STATUS_DECISION     (1u << 2)
#define MZ_EC_STATUS_UPDATING     (1u << 3)
#define MZ_EC_STATUS_TX_ON_SHIFT  16u
#define MZ_EC_STATUS_TX_ON_MASK   0x01FF0000u

/* EC_CTRL */
#define MZ_EC_CTRL_FREEZE         (1u << 0)

/* Step control: fields, ranges and reset values */
#define MZ_NLMS_LEAK_SHIFT_MASK   0x0000000Fu
#define MZ_NLMS_LEAK_SHIFT_MIN    6u
#define MZ_NLMS_LEAK_SHIFT_MAX    8u
#define MZ_NLMS_LEAK_RESET        8u
#define MZ_NLMS_EPS_MASK          0x0000FFFFu
#define MZ_NLMS_EPS_MIN           1u
#define MZ_NLMS_EPS_RESET         16u
#define MZ_NLMS_MU_MASK           0x0000FFFFu
#define MZ_NLMS_MU_TRACK_RESET    683u
#define MZ_NLMS_MU_GEAR0_RESET    43690u
#define MZ_NLMS_MU_GEAR1_RESET    21845u
#define MZ_NLMS_MU_GEAR2_RESET    10923u
#define MZ_NLMS_MU_GEAR3_RESET    5461u
#define MZ_NLMS_GEAR_LEN_MASK     0x000FFFFFu
#define MZ_NLMS_GEAR_LEN0_RESET   4096u
#define MZ_NLMS_GEAR_LEN1_RESET   4096u
#define MZ_NLMS_GEAR_LEN2_RESET   8192u
#define MZ_NLMS_G_MASK            0x0FFFFFFFu

/* Receiver front end */
#define MZ_RX_GAIN_MASK           0x0000FFFFu
#define MZ_RX_GAIN_RESET          0x2000u
#define MZ_RX_DC_SHIFT_MASK       0x0000001Fu
#define MZ_RX_DC_SHIFT_MIN        8u
#define MZ_RX_DC_SHIFT_MAX        24u
#define MZ_RX_DC_SHIFT_RESET      16u

/* Receiver: fields, ranges and reset values */
#define MZ_RX_FFE_CTRL_REF_TAP_SHIFT  0u
#define MZ_RX_FFE_CTRL_REF_TAP_MASK   0x0000001Fu
#define MZ_RX_FFE_CTRL_MU_SHIFT_SHIFT 8u
#define MZ_RX_FFE_CTRL_MU_SHIFT_MASK  0x00001F00u
#define MZ_RX_FFE_CTRL_START_SHIFT    16u
#define MZ_RX_FFE_CTRL_START_MASK     0xFFFF0000u
#define MZ_RX_FFE_REF_TAP_RESET       10u
#define MZ_RX_FFE_MU_SHIFT_MIN        2u
#define MZ_RX_FFE_MU_SHIFT_MAX        24u
#define MZ_RX_FFE_MU_SHIFT_RESET      10u
#define MZ_RX_FFE_START_RESET         4096u
#define MZ_RX_FFE_REF_MASK            0x00FFFFFFu
#define MZ_RX_FFE_REF_RESET           0x040000u
#define MZ_RX_DFE_MU_SHIFT_MASK       0x0000001Fu
#define MZ_RX_DFE_MU_SHIFT_MIN        6u
#define MZ_RX_DFE_MU_SHIFT_MAX        20u
#define MZ_RX_DFE_MU_SHIFT_RESET      10u
#define MZ_RX_TIMING_KP_SHIFT         0u
#define MZ_RX_TIMING_KP_MASK          0x0000001Fu
#define MZ_RX_TIMING_KI_SHIFT         8u
#define MZ_RX_TIMING_KI_MASK          0x00001F00u
#define MZ_RX_TIMING_I_EN             (1u << 16)
#define MZ_RX_TIMING_GAIN_MAX         16u
#define MZ_RX_TIMING_KP_RESET         12u
#define MZ_RX_TIMING_KI_RESET         4u

/* Monitors */
#define MZ_MON_CTRL_MON_SHIFT_SHIFT   0u
#define MZ_MON_CTRL_MON_SHIFT_MASK    0x0000001Fu
#define MZ_MON_CTRL_ED_SHIFT_SHIFT    8u
#define MZ_MON_CTRL_ED_SHIFT_MASK     0x00001F00u
#define MZ_MON_SHIFT_MIN              4u
#define MZ_MON_SHIFT_MAX              16u
#define MZ_MON_SHIFT_RESET            10u
#define MZ_MON_ED_SHIFT_MIN           2u
#define MZ_MON_ED_SHIFT_MAX           12u
#define MZ_MON_ED_SHIFT_RESET         6u
#define MZ_MON_PM_GROWTH_MASK         0x00FFFFFFu

/* Sequencer: fields, ranges and reset values */
#define MZ_SEQ_LEN_MASK               0x000FFFFFu
#define MZ_SEQ_LEN_MIN                1u
#define MZ_SEQ_QUIET_RESET            2048u
#define MZ_SEQ_SEG2_RESET             16384u
#define MZ_SEQ_SEG3_RESET             16384u
#define MZ_SEQ_SEG4_RESET             32768u
#define MZ_SEQ_SEG5_RESET             32768u
#define MZ_SEQ_GUARD_MASK             0x0000FFFFu
#define MZ_SEQ_GUARD_RESET            1024u
#define MZ_SEQ_EXPORT_TIMEOUT_RESET   65536u
#define MZ_SEQ_SILENCE_TIMEOUT_RESET  524288u
#define MZ_SEQ_ED_LEVEL_RESET         0x00004000u
#define MZ_SEQ_ERLE_MIN_MASK          0x000FFFFFu
#define MZ_SEQ_ERLE_MIN_RESET         31623u
#define MZ_SEQ_MSE_MAX_RESET          0x00040000u
#define MZ_SEQ_LOS_METRIC_MASK        0x00FFFFFFu
#define MZ_SEQ_LOS_METRIC_RESET       0x019000u
#define MZ_SEQ_LOS_COUNT_MASK         0x0000FFFFu
#define MZ_SEQ_LOS_COUNT_MIN          1u
#define MZ_SEQ_LOS_COUNT_RESET        256u

/* IRQ_STATUS and IRQ_ENABLE */
#define MZ_IRQ_ADC_OVER        (1u << 0)
#define MZ_IRQ_ADC_UNDER       (1u << 1)
#define MZ_IRQ_DAC_UNDER       (1u << 2)
#define MZ_IRQ_TX_UNDERRUN     (1u << 3)
#define MZ_IRQ_RX_OVERRUN      (1u << 4)
#define MZ_IRQ_FAIL            (1u << 5)
#define MZ_IRQ_SIGNAL_LOST     (1u << 6)
#define MZ_IRQ_STATE_CHANGE    (1u << 7)
#define MZ_IRQ_SATURATION      (1u << 8)
#define MZ_IRQ_ALL             0x000001FFu

/* Coefficient windows, offsets in a pair window */
#define MZ_PRE_STAGE           0x0400u
#define MZ_PRE_ACTIVE          0x0500u
#define MZ_EXPORT              0x0600u
#define MZ_DFE                 0x0700u
#define MZ_FFE                 0x0800u
#define MZ_SHP_BANK0           0x0A00u
#define MZ_SHP_BANK1           0x0C00u
#define MZ_ECHO                0x1000u

#define MZ_PRE_TAPS            64u
#define MZ_DFE_WORDS           64u
#define MZ_FFE_WORDS           32u
#define MZ_SHP_TAPS            96u
#define MZ_ECHO_TAPS_PER_PHASE 384u

/* Precoder and export tap k counts from 1 */
#define MZ_PRE_STAGE_TAP(k)    (MZ_PRE_STAGE + 4u * ((unsigned)(k) - 1u))
#define MZ_PRE_ACTIVE_TAP(k)   (MZ_PRE_ACTIVE + 4u * ((unsigned)(k) - 1u))
#define MZ_EXPORT_TAP(k)       (MZ_EXPORT + 4u * ((unsigned)(k) - 1u))
#define MZ_SHP_TAP(bank, j)    (MZ_SHP_BANK0 + 0x200u * (unsigned)(bank) + 4u * (unsigned)(j))
#define MZ_ECHO_TAP(q, k) \
  (MZ_ECHO + 4u * (MZ_ECHO_TAPS_PER_PHASE * (unsigned)(q) + (unsigned)(k)))

#endif
