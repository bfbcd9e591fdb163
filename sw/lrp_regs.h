#ifndef LRP_REGS_H
#define LRP_REGS_H

#include <stdint.h>

/* Byte offsets from the block base */
#define LRP_ID                 0x000u
#define LRP_CTRL               0x004u
#define LRP_STATUS             0x008u
#define LRP_ACTIVE_ID          0x00Cu
#define LRP_COMMIT             0x010u
#define LRP_COMMIT_STATUS      0x014u
#define LRP_IRQ_STATUS         0x018u
#define LRP_IRQ_ENABLE         0x01Cu
#define LRP_SAFETY_CAP         0x020u
#define LRP_CAL_ADDR           0x024u
#define LRP_CAL_DATA           0x028u
#define LRP_MODE               0x02Cu
#define LRP_KERNEL_META(n)     (0x030u + 4u * (uint32_t)(n))
#define LRP_PROFILE_A          0x040u
#define LRP_PROFILE_B          0x080u
#define LRP_RUN_PROFILE        0x0C0u
#define LRP_FRAMES_STARTED     0x100u
#define LRP_FRAMES_DONE        0x104u
#define LRP_HELD_CYCLES        0x108u
#define LRP_UNATTRIBUTED       0x10Cu
#define LRP_STRAY_MARKERS      0x110u
#define LRP_COUNTER_CLEAR      0x114u
#define LRP_LF_NUMBER          0x120u
#define LRP_LF_INFO            0x124u
#define LRP_LF_SHOTS           0x128u
#define LRP_LF_ACCEPTED        0x12Cu
#define LRP_LF_GATED           0x130u
#define LRP_LF_OUT_OF_WINDOW   0x134u
#define LRP_LF_MISSED          0x138u
#define LRP_LF_DROPPED         0x13Cu
#define LRP_LF_SAT_LOST        0x140u
#define LRP_LF_SHIFT_SHOTS(n)  (0x144u + 4u * (uint32_t)(n))
#define LRP_LF_ECC             0x154u
#define LRP_LF_UE_MASK_LO      0x158u
#define LRP_LF_UE_MASK_HI      0x15Cu
#define LRP_LF_SHIFTS(j)       (0x160u + 4u * (uint32_t)(j))
#define LRP_ADAPT_STATE_A(j)   (0x180u + 4u * (uint32_t)(j))
#define LRP_ADAPT_STATE_B(j)   (0x1A0u + 4u * (uint32_t)(j))
#define LRP_DMA_CTRL           0x200u
#define LRP_DMA_STATUS         0x204u
#define LRP_DMA_ERR_ADDR       0x208u
#define LRP_DMA_HIST_BASE      0x20Cu
#define LRP_DMA_POINTS_BASE    0x210u
#define LRP_DESC_SEL           0x214u
#define LRP_DIM_OFFSET         0x218u
#define LRP_DIM_STRIDE         0x21Cu
#define LRP_DIM_SIZE           0x220u
#define LRP_MOD_CTRL           0x224u
#define LRP_MOD_DISP           0x228u
#define LRP_DESC_COUNT         0x22Cu
#define LRP_DMA_LOAD           0x230u
#define LRP_AGE_LOWER_HIST     0x234u
#define LRP_AGE_HIGHER_HIST    0x238u
#define LRP_AGE_LOWER_POINTS   0x23Cu
#define LRP_AGE_HIGHER_POINTS  0x240u
#define LRP_LD_NUMBER          0x280u
#define LRP_LD_INFO            0x284u
#define LRP_LD_LENGTH          0x288u
#define LRP_LD_SHIFTS(j)       (0x290u + 4u * (uint32_t)(j))
#define LRP_LD_UE_MASK_LO      0x2B0u
#define LRP_LD_UE_MASK_HI      0x2B4u
#define LRP_ECC_STATUS         0x300u
#define LRP_ECC_CE_COUNT       0x304u
#define LRP_ECC_UE_COUNT       0x308u
#define LRP_ECC_UE_CAPTURE     0x30Cu
#define LRP_ECC_INJECT         0x310u

#define LRP_ID_VALUE           0x4C525015u

/* ID */
#define LRP_ID_BLOCK_SHIFT     8
#define LRP_ID_BLOCK_MASK      0xFFFFFF00u
#define LRP_ID_MAJOR_SHIFT     4
#define LRP_ID_MAJOR_MASK      0x000000F0u
#define LRP_ID_MINOR_SHIFT     0
#define LRP_ID_MINOR_MASK      0x0000000Fu

/* CTRL */
#define LRP_CTRL_ENABLE_SHIFT  0
#define LRP_CTRL_ENABLE_MASK   0x00000001u

/* STATUS */
#define LRP_STATUS_CFG_VALID_SHIFT      0
#define LRP_STATUS_CFG_VALID_MASK       0x00000001u
#define LRP_STATUS_RUNNING_SHIFT        1
#define LRP_STATUS_RUNNING_MASK         0x00000002u
#define LRP_STATUS_HELD_SHIFT           2
#define LRP_STATUS_HELD_MASK            0x00000004u
#define LRP_STATUS_INIT_DONE_SHIFT      3
#define LRP_STATUS_INIT_DONE_MASK       0x00000008u
#define LRP_STATUS_BUFFER0_STATE_SHIFT  4
#define LRP_STATUS_BUFFER0_STATE_MASK   0x00000030u
#define LRP_STATUS_BUFFER1_STATE_SHIFT  6
#define LRP_STATUS_BUFFER1_STATE_MASK   0x000000C0u

#define LRP_BUFFER_FREE          0u
#define LRP_BUFFER_ACCUMULATING  1u
#define LRP_BUFFER_DRAINING      2u
#define LRP_BUFFER_PROCESSING    3u

/* ACTIVE_ID */
#define LRP_ACTIVE_ID_ID_SHIFT         0
#define LRP_ACTIVE_ID_ID_MASK          0x000000FFu
#define LRP_ACTIVE_ID_PROFILE_B_SHIFT  8
#define LRP_ACTIVE_ID_PROFILE_B_MASK   0x00000100u
#define LRP_ACTIVE_ID_BUFFER_SHIFT     9
#define LRP_ACTIVE_ID_BUFFER_MASK      0x00000200u

/* COMMIT */
#define LRP_COMMIT_COMMIT_SHIFT  0
#define LRP_COMMIT_COMMIT_MASK   0x00000001u

/* COMMIT_STATUS */
#define LRP_COMMIT_STATUS_REASON_SHIFT        0
#define LRP_COMMIT_STATUS_REASON_MASK         0x0000000Fu
#define LRP_COMMIT_STATUS_REFUSED_SHIFT       4
#define LRP_COMMIT_STATUS_REFUSED_MASK        0x00000010u
#define LRP_COMMIT_STATUS_PROFILE_SHIFT       5
#define LRP_COMMIT_STATUS_PROFILE_MASK        0x00000020u
#define LRP_COMMIT_STATUS_COMMITTED_ID_SHIFT  8
#define LRP_COMMIT_STATUS_COMMITTED_ID_MASK   0x0000FF00u
#define LRP_COMMIT_STATUS_CFG_VALID_SHIFT     16
#define LRP_COMMIT_STATUS_CFG_VALID_MASK      0x00010000u

/* Commit refusal reasons */
#define LRP_REASON_NONE           0u
#define LRP_REASON_GATE_RANGE     1u
#define LRP_REASON_BINS_MEMORY    2u
#define LRP_REASON_FRAME_SHORT    3u
#define LRP_REASON_SPAD_LATE      4u
#define LRP_REASON_SLOT_SHORT     5u
#define LRP_REASON_DEAD_TIME      6u
#define LRP_REASON_ZERO_SHOTS     7u
#define LRP_REASON_KERNEL         8u
#define LRP_REASON_ZOOM_WINDOW    9u
#define LRP_REASON_FIELD_RANGE    10u
#define LRP_REASON_FINE_DEAD_TIME 11u
#define LRP_REASON_SPATIAL_WEIGHTS 12u
#define LRP_REASON_SPATIAL_ADAPT  13u
#define LRP_REASON_ADAPT_SHOTS    14u
#define LRP_REASON_ADAPT_MARKS    15u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define LRP_IRQ_FRAME_DONE      0
#define LRP_IRQ_COMMIT_DONE     1
#define LRP_IRQ_COMMIT_REFUSED  2
#define LRP_IRQ_QUEUE_DROP      3
#define LRP_IRQ_SATURATION      4
#define LRP_IRQ_SAFETY_CAP      5
#define LRP_IRQ_FRAME_HELD      6
#define LRP_IRQ_INGRESS_ERROR   7
#define LRP_IRQ_DMA_ERROR       8
#define LRP_IRQ_DMA_REFUSED     9
#define LRP_IRQ_DUMP_CUT        10
#define LRP_IRQ_ECC_CE          11
#define LRP_IRQ_ECC_UE          12
#define LRP_IRQ_BIT(irq)        (1u << (irq))
#define LRP_IRQ_ALL_MASK        0x00001FFFu

/* SAFETY_CAP */
#define LRP_SAFETY_CAP_CAP_SHIFT   0
#define LRP_SAFETY_CAP_CAP_MASK    0x000007FFu
#define LRP_SAFETY_CAP_LOCK_SHIFT  31
#define LRP_SAFETY_CAP_LOCK_MASK   0x80000000u
#define LRP_SAFETY_CAP_RESET       0x00000400u

/* CAL_ADDR and the calibration tables */
#define LRP_CAL_ADDR_INDEX_SHIFT  0
#define LRP_CAL_ADDR_INDEX_MASK   0x000000FFu
#define LRP_CAL_ADDR_TABLE_SHIFT  8
#define LRP_CAL_ADDR_TABLE_MASK   0x00000300u

#define LRP_CAL_TABLE_OFFSETS     0u
#define LRP_CAL_TABLE_KERNELS     1u
#define LRP_CAL_TABLE_WINDOWS     2u
#define LRP_CAL_TABLE_SHOTS       3u
#define LRP_CAL_OFFSETS_ENTRIES   64u
#define LRP_CAL_KERNELS_ENTRIES   64u
#define LRP_CAL_WINDOWS_ENTRIES   128u
#define LRP_CAL_SHOTS_ENTRIES     64u
#define LRP_CAL_KERNEL_INDEX(kernel, tap)    (16u * (uint32_t)(kernel) + (uint32_t)(tap))
#define LRP_CAL_WINDOW_INDEX(channel, window) (2u * (uint32_t)(channel) + (uint32_t)(window))

#define LRP_CAL_OFFSET_SHIFT        0
#define LRP_CAL_OFFSET_MASK         0x0000FFFFu
#define LRP_CAL_TAP_SHIFT           0
#define LRP_CAL_TAP_MASK            0x000000FFu
#define LRP_CAL_WINDOW_START_SHIFT  0
#define LRP_CAL_WINDOW_START_MASK   0x00003FFFu
#define LRP_CAL_WINDOW_VALID_SHIFT  31
#define LRP_CAL_WINDOW_VALID_MASK   0x80000000u
#define LRP_CAL_SHOTS_SHIFT_SHIFT   0
#define LRP_CAL_SHOTS_SHIFT_MASK    0x00000007u

/* MODE */
#define LRP_MODE_MODE_SHIFT   0
#define LRP_MODE_MODE_MASK    0x00000003u
#define LRP_MODE_COLS_SHIFT   4
#define LRP_MODE_COLS_MASK    0x00000030u
#define LRP_MODE_COARSE       0u
#define LRP_MODE_ZOOM         1u
#define LRP_MODE_INTERLEAVE   2u

/* COLS codes, 0 keeps the reset grid of 8 columns */
#define LRP_COLS_8            0u
#define LRP_COLS_1            1u
#define LRP_COLS_2            2u
#define LRP_COLS_4            3u
#define LRP_COLS_COUNT(code)  ((code) == 0u ? 8u : 1u << ((uint32_t)(code) - 1u))

/* KERNEL_META */
#define LRP_KERNEL_META_LENGTH_SHIFT  0
#define LRP_KERNEL_META_LENGTH_MASK   0x0000001Fu
#define LRP_KERNEL_META_CENTRE_SHIFT  8
#define LRP_KERNEL_META_CENTRE_MASK   0x00000F00u
#define LRP_KERNEL_META_RESET         0x00000001u
#define LRP_NUM_KERNELS               4u
#define LRP_MAX_TAPS                  16u

/* Profile block, offsets from LRP_PROFILE_A, LRP_PROFILE_B or LRP_RUN_PROFILE */
#define LRP_PROFILE_BINNING   0x00u
#define LRP_PROFILE_SHOTS     0x04u
#define LRP_PROFILE_PERIOD    0x08u
#define LRP_PROFILE_CHMASK_LO 0x0Cu
#define LRP_PROFILE_CHMASK_HI 0x10u
#define LRP_PROFILE_SPAD      0x14u
#define LRP_PROFILE_GATE      0x18u
#define LRP_PROFILE_RANGE     0x1Cu
#define LRP_PROFILE_AMBIENT   0x20u
#define LRP_PROFILE_PILEUP    0x24u
#define LRP_PROFILE_DETECT    0x28u
#define LRP_PROFILE_DUMP      0x2Cu
#define LRP_PROFILE_SPATIAL   0x30u
#define LRP_PROFILE_WEIGHTS   0x34u
#define LRP_PROFILE_ADAPT     0x38u
#define LRP_PROFILE_MARKS     0x3Cu
#define LRP_PROFILE_WORDS     16u

#define LRP_BINNING_BIN_SHIFT_SHIFT   0
#define LRP_BINNING_BIN_SHIFT_MASK    0x00000007u
#define LRP_BINNING_ZOOM_SHIFT_SHIFT  4
#define LRP_BINNING_ZOOM_SHIFT_MASK   0x00000030u
#define LRP_BINNING_ZOOM_SHIFT        8
#define LRP_BINNING_ZOOM_MASK         0x00000100u
#define LRP_BINNING_MANUAL_SHIFT      9
#define LRP_BINNING_MANUAL_MASK       0x00000200u
#define LRP_BINNING_MISS_LIMIT_SHIFT  12
#define LRP_BINNING_MISS_LIMIT_MASK   0x0000F000u

#define LRP_SHOTS_SHOTS_SHIFT  0
#define LRP_SHOTS_SHOTS_MASK   0x0000FFFFu

#define LRP_PERIOD_PERIOD_CYC_SHIFT        0
#define LRP_PERIOD_PERIOD_CYC_MASK         0x0000FFFFu
#define LRP_PERIOD_DITHER_AMPLITUDE_SHIFT  16
#define LRP_PERIOD_DITHER_AMPLITUDE_MASK   0x00FF0000u
#define LRP_PERIOD_DITHER_ENABLE_SHIFT     31
#define LRP_PERIOD_DITHER_ENABLE_MASK      0x80000000u

#define LRP_SPAD_SPAD_ON_SHIFT   0
#define LRP_SPAD_SPAD_ON_MASK    0x00000FFFu
#define LRP_SPAD_SPAD_OFF_SHIFT  16
#define LRP_SPAD_SPAD_OFF_MASK   0x0FFF0000u

#define LRP_GATE_GATE_START_SHIFT  0
#define LRP_GATE_GATE_START_MASK   0x00003FFFu
#define LRP_GATE_GATE_END_SHIFT    16
#define LRP_GATE_GATE_END_MASK     0x7FFF0000u

#define LRP_RANGE_RANGE_END_SHIFT  0
#define LRP_RANGE_RANGE_END_MASK   0x00007FFFu
#define LRP_RANGE_TDC_BOUND_SHIFT  16
#define LRP_RANGE_TDC_BOUND_MASK   0x0FFF0000u

#define LRP_AMBIENT_AMBIENT_START_SHIFT   0
#define LRP_AMBIENT_AMBIENT_START_MASK    0x000003FFu
#define LRP_AMBIENT_AMBIENT_LENGTH_SHIFT  16
#define LRP_AMBIENT_AMBIENT_LENGTH_MASK   0x07FF0000u

#define LRP_PILEUP_ENABLE_SHIFT     0
#define LRP_PILEUP_ENABLE_MASK      0x00000001u
#define LRP_PILEUP_DEAD_TIME_SHIFT  8
#define LRP_PILEUP_DEAD_TIME_MASK   0x0000FF00u
#define LRP_PILEUP_FINE_PILEUP_SHIFT     16
#define LRP_PILEUP_FINE_PILEUP_MASK      0x00010000u
#define LRP_PILEUP_FINE_DEAD_TIME_SHIFT  24
#define LRP_PILEUP_FINE_DEAD_TIME_MASK   0xFF000000u

#define LRP_DETECT_KERNEL_SHIFT      0
#define LRP_DETECT_KERNEL_MASK       0x00000003u
#define LRP_DETECT_K_SHIFT           8
#define LRP_DETECT_K_MASK            0x0000FF00u
#define LRP_DETECT_NMS_RADIUS_SHIFT  16
#define LRP_DETECT_NMS_RADIUS_MASK   0x00070000u
#define LRP_DETECT_CENTROID_SHIFT    20
#define LRP_DETECT_CENTROID_MASK     0x00100000u

#define LRP_DUMP_DUMP_INTERVAL_SHIFT  0
#define LRP_DUMP_DUMP_INTERVAL_MASK   0x000000FFu

/* GATE and the weights are UQ4.4, so 0x10 is 1.0 */
#define LRP_SPATIAL_SPATIAL_SHIFT  0
#define LRP_SPATIAL_SPATIAL_MASK   0x00000001u
#define LRP_SPATIAL_GATE_SHIFT     8
#define LRP_SPATIAL_GATE_MASK      0x0000FF00u

#define LRP_WEIGHTS_W_CENTRE_SHIFT  0
#define LRP_WEIGHTS_W_CENTRE_MASK   0x000000FFu
#define LRP_WEIGHTS_W_EDGE_SHIFT    8
#define LRP_WEIGHTS_W_EDGE_MASK     0x0000FF00u
#define LRP_WEIGHTS_W_CORNER_SHIFT  16
#define LRP_WEIGHTS_W_CORNER_MASK   0x00FF0000u

/* ADAPT and MARKS; CONF_HIGH is in 1/8 sigma and the marks in counts of echo 0 before scaling */
#define LRP_ADAPT_ADAPT_SHIFT      0
#define LRP_ADAPT_ADAPT_MASK       0x00000003u
#define LRP_ADAPT_SHIFT_MAX_SHIFT  4
#define LRP_ADAPT_SHIFT_MAX_MASK   0x00000070u
#define LRP_ADAPT_CONF_HIGH_SHIFT  8
#define LRP_ADAPT_CONF_HIGH_MASK   0x0000FF00u
#define LRP_ADAPT_OFF              0u
#define LRP_ADAPT_MANUAL           1u
#define LRP_ADAPT_AUTO             2u
#define LRP_SHIFT_MAX_LIMIT        7u
#define LRP_MIN_SELECTED_SHOTS     16u

#define LRP_MARKS_INT_LOW_SHIFT    0
#define LRP_MARKS_INT_LOW_MASK     0x0000FFFFu
#define LRP_MARKS_INT_HIGH_SHIFT   16
#define LRP_MARKS_INT_HIGH_MASK    0xFFFF0000u

/* COUNTER_CLEAR, which also clears ECC_CE_COUNT and ECC_UE_COUNT */
#define LRP_COUNTER_CLEAR_CLEAR_SHIFT  0
#define LRP_COUNTER_CLEAR_CLEAR_MASK   0x00000001u

/* LF_INFO and LF_SHOTS */
#define LRP_LF_INFO_ID_SHIFT           0
#define LRP_LF_INFO_ID_MASK            0x000000FFu
#define LRP_LF_INFO_PROFILE_B_SHIFT    8
#define LRP_LF_INFO_PROFILE_B_MASK     0x00000100u
#define LRP_LF_INFO_BUFFER_SHIFT       9
#define LRP_LF_INFO_BUFFER_MASK        0x00000200u
#define LRP_LF_INFO_DUMP_SHIFT         10
#define LRP_LF_INFO_DUMP_MASK          0x00000400u
#define LRP_LF_INFO_POINT_COUNT_SHIFT  16
#define LRP_LF_INFO_POINT_COUNT_MASK   0x01FF0000u

#define LRP_LF_SHOTS_FIRED_SHIFT       0
#define LRP_LF_SHOTS_FIRED_MASK        0x0000FFFFu
#define LRP_LF_SHOTS_SUPPRESSED_SHIFT  16
#define LRP_LF_SHOTS_SUPPRESSED_MASK   0xFFFF0000u

/* LF_SHIFT_SHOTS(n) holds count[2n] and count[2n+1], the fired slots whose index is a multiple
   of 2^s; LRP_LF_SHIFT_SHOTS_WORD(s) and LRP_LF_SHIFT_SHOTS_GET(word, s) find count[s] */
#define LRP_LF_SHIFT_SHOTS_WORDS       4u
#define LRP_LF_SHIFT_SHOTS_EVEN_SHIFT  0
#define LRP_LF_SHIFT_SHOTS_EVEN_MASK   0x0000FFFFu
#define LRP_LF_SHIFT_SHOTS_ODD_SHIFT   16
#define LRP_LF_SHIFT_SHOTS_ODD_MASK    0xFFFF0000u
#define LRP_LF_SHIFT_SHOTS_WORD(s)     LRP_LF_SHIFT_SHOTS((uint32_t)(s) >> 1)
#define LRP_LF_SHIFT_SHOTS_GET(word, s) \
  (((uint32_t)(word) >> (16u * ((uint32_t)(s) & 1u))) & 0xFFFFu)

/* ADAPT_STATE_A(j), ADAPT_STATE_B(j), LF_SHIFTS(j) and LD_SHIFTS(j): the shift of channel
   8j + k in bits 4k+2:4k; the LRP_SHIFTS_ names are the same layout */
#define LRP_ADAPT_STATE_WORDS          8u
#define LRP_ADAPT_STATE_WORD(channel)  ((uint32_t)(channel) >> 3)
#define LRP_ADAPT_STATE_GET(word, channel) \
  (((uint32_t)(word) >> (4u * ((uint32_t)(channel) & 7u))) & 0x7u)
#define LRP_SHIFTS_WORDS               LRP_ADAPT_STATE_WORDS
#define LRP_SHIFTS_WORD(channel)       LRP_ADAPT_STATE_WORD(channel)
#define LRP_SHIFTS_GET(word, channel)  LRP_ADAPT_STATE_GET(word, channel)

/* LD_INFO and LD_LENGTH, the last dump frame; LD_NUMBER holds its frame number */
#define LRP_LD_INFO_ID_SHIFT         0
#define LRP_LD_INFO_ID_MASK          0x000000FFu
#define LRP_LD_INFO_FORMAT_SHIFT     8
#define LRP_LD_INFO_FORMAT_MASK      0x00000100u
#define LRP_LD_INFO_CUT_SHIFT        9
#define LRP_LD_INFO_CUT_MASK         0x00000200u
#define LRP_LD_INFO_DMA_ERROR_SHIFT  10
#define LRP_LD_INFO_DMA_ERROR_MASK   0x00000400u
#define LRP_LD_INFO_VALID_SHIFT      11
#define LRP_LD_INFO_VALID_MASK       0x00000800u

#define LRP_LD_LENGTH_BEATS_SHIFT    0
#define LRP_LD_LENGTH_BEATS_MASK     0x0000FFFFu

/* LF_ECC, the frame's corrected and uncorrectable row reads, each saturating at 0xFFFF */
#define LRP_LF_ECC_CE_SHIFT  0
#define LRP_LF_ECC_CE_MASK   0x0000FFFFu
#define LRP_LF_ECC_UE_SHIFT  16
#define LRP_LF_ECC_UE_MASK   0xFFFF0000u

/* LF_UE_MASK_LO and _HI, LD_UE_MASK_LO and _HI: bit c of LO is channel c, bit c of HI is
   channel 32 + c */
#define LRP_UE_MASK_WORD(channel)       ((uint32_t)(channel) >> 5)
#define LRP_UE_MASK_GET(word, channel)  (((uint32_t)(word) >> ((uint32_t)(channel) & 31u)) & 1u)

/* ECC_STATUS, every bit write-one-to-clear; clearing UE lets the next UE be captured */
#define LRP_ECC_STATUS_CE_SHIFT             0
#define LRP_ECC_STATUS_CE_MASK              0x00000001u
#define LRP_ECC_STATUS_UE_SHIFT             1
#define LRP_ECC_STATUS_UE_MASK              0x00000002u
#define LRP_ECC_STATUS_INJECT_FIRED_SHIFT   2
#define LRP_ECC_STATUS_INJECT_FIRED_MASK    0x00000004u

/* ECC_UE_CAPTURE, the first UE since ECC_STATUS.UE was clear; the other fields read zero while
   VALID is clear */
#define LRP_ECC_UE_CAPTURE_BUFFER_SHIFT    0
#define LRP_ECC_UE_CAPTURE_BUFFER_MASK     0x00000001u
#define LRP_ECC_UE_CAPTURE_BANK_SHIFT      1
#define LRP_ECC_UE_CAPTURE_BANK_MASK       0x0000001Eu
#define LRP_ECC_UE_CAPTURE_ROW_SHIFT       5
#define LRP_ECC_UE_CAPTURE_ROW_MASK        0x00007FE0u
#define LRP_ECC_UE_CAPTURE_SYNDROME_SHIFT  16
#define LRP_ECC_UE_CAPTURE_SYNDROME_MASK   0x00FF0000u
#define LRP_ECC_UE_CAPTURE_VALID_SHIFT     31
#define LRP_ECC_UE_CAPTURE_VALID_MASK      0x80000000u

/* ECC_INJECT; the bit indices are stored bits, data bits 0 to 63 and check bit j at 64 + j. A
   write arms the injection with ARM 1 or disarms it with ARM 0, and bit 31 reads ARMED */
#define LRP_ECC_INJECT_BIT_A_SHIFT    0
#define LRP_ECC_INJECT_BIT_A_MASK     0x0000007Fu
#define LRP_ECC_INJECT_BIT_B_SHIFT    8
#define LRP_ECC_INJECT_BIT_B_MASK     0x00007F00u
#define LRP_ECC_INJECT_DOUBLE_SHIFT   15
#define LRP_ECC_INJECT_DOUBLE_MASK    0x00008000u
#define LRP_ECC_INJECT_BANK_SHIFT     16
#define LRP_ECC_INJECT_BANK_MASK      0x000F0000u
#define LRP_ECC_INJECT_ROW_SHIFT      20
#define LRP_ECC_INJECT_ROW_MASK       0x3FF00000u
#define LRP_ECC_INJECT_ANY_ROW_SHIFT  30
#define LRP_ECC_INJECT_ANY_ROW_MASK   0x40000000u
#define LRP_ECC_INJECT_ARM_SHIFT      31
#define LRP_ECC_INJECT_ARM_MASK       0x80000000u
#define LRP_ECC_CHECK_BIT(j)          (64u + (uint32_t)(j))

/* DMA_CTRL */
#define LRP_DMA_CTRL_HIST_ENABLE_SHIFT    0
#define LRP_DMA_CTRL_HIST_ENABLE_MASK     0x00000001u
#define LRP_DMA_CTRL_POINTS_ENABLE_SHIFT  1
#define LRP_DMA_CTRL_POINTS_ENABLE_MASK   0x00000002u

/* DMA_STATUS, bits 0 and 17 are write-one-to-clear */
#define LRP_DMA_STATUS_ERROR_SHIFT               0
#define LRP_DMA_STATUS_ERROR_MASK                0x00000001u
#define LRP_DMA_STATUS_ERROR_STREAM_SHIFT        1
#define LRP_DMA_STATUS_ERROR_STREAM_MASK         0x00000002u
#define LRP_DMA_STATUS_ERROR_RESP_SHIFT          2
#define LRP_DMA_STATUS_ERROR_RESP_MASK           0x0000000Cu
#define LRP_DMA_STATUS_HIST_LOADED_SHIFT         4
#define LRP_DMA_STATUS_HIST_LOADED_MASK          0x00000010u
#define LRP_DMA_STATUS_POINTS_LOADED_SHIFT       5
#define LRP_DMA_STATUS_POINTS_LOADED_MASK        0x00000020u
#define LRP_DMA_STATUS_HIST_LOAD_REASON_SHIFT    8
#define LRP_DMA_STATUS_HIST_LOAD_REASON_MASK     0x00000700u
#define LRP_DMA_STATUS_POINTS_LOAD_REASON_SHIFT  12
#define LRP_DMA_STATUS_POINTS_LOAD_REASON_MASK   0x00007000u
#define LRP_DMA_STATUS_LOAD_BUSY_SHIFT           16
#define LRP_DMA_STATUS_LOAD_BUSY_MASK            0x00010000u
#define LRP_DMA_STATUS_DUMP_CUT_SHIFT            17
#define LRP_DMA_STATUS_DUMP_CUT_MASK             0x00020000u

#define LRP_DMA_BASE_MASK  0xFFFFFFF0u

/* Streams, descriptor staging and load refusal reasons */
#define LRP_STREAM_HIST    0u
#define LRP_STREAM_POINTS  1u

#define LRP_DESC_SEL_STREAM_SHIFT  0
#define LRP_DESC_SEL_STREAM_MASK   0x00000001u
#define LRP_DESC_SEL_INDEX_SHIFT   1
#define LRP_DESC_SEL_INDEX_MASK    0x00000006u

#define LRP_DIM_SIZE_SIZE_SHIFT  0
#define LRP_DIM_SIZE_SIZE_MASK   0x0000FFFFu

#define LRP_MOD_CTRL_TARGET_SHIFT    0
#define LRP_MOD_CTRL_TARGET_MASK     0x00000003u
#define LRP_MOD_CTRL_PARAM_SHIFT     4
#define LRP_MOD_CTRL_PARAM_MASK      0x00000030u
#define LRP_MOD_CTRL_SUBTRACT_SHIFT  8
#define LRP_MOD_CTRL_SUBTRACT_MASK   0x00000100u
#define LRP_MOD_CTRL_COUNT_SHIFT     16
#define LRP_MOD_CTRL_COUNT_MASK      0xFFFF0000u

#define LRP_MOD_PARAM_OFFSET  0u
#define LRP_MOD_PARAM_STRIDE  1u
#define LRP_MOD_PARAM_SIZE    2u

#define LRP_DESC_COUNT_NUM_DIMS_SHIFT  0
#define LRP_DESC_COUNT_NUM_DIMS_MASK   0x00000007u
#define LRP_DESC_COUNT_NUM_MODS_SHIFT  4
#define LRP_DESC_COUNT_NUM_MODS_MASK   0x00000070u
#define LRP_DESC_COUNT_FORMAT_SHIFT    8
#define LRP_DESC_COUNT_FORMAT_MASK     0x00000100u

/* FORMAT of the histogram stream; the point stream reads RAW */
#define LRP_FORMAT_RAW     0u
#define LRP_FORMAT_PACKED  1u

#define LRP_DMA_LOAD_STREAM_SHIFT  0
#define LRP_DMA_LOAD_STREAM_MASK   0x00000001u

#define LRP_DMA_REASON_NONE          0u
#define LRP_DMA_REASON_INNER_STRIDE  1u
#define LRP_DMA_REASON_INNER_SIZE    2u
#define LRP_DMA_REASON_DIMS          3u
#define LRP_DMA_REASON_MOD_TARGET    4u
#define LRP_DMA_REASON_PACKED_ALIGN  5u

/* Field helpers, for masks that are already shifted into place */
#define LRP_FIELD_GET(value, field) (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define LRP_FIELD_PREP(value, field) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

#endif /* LRP_REGS_H */
