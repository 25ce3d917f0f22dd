/* =============================================================================
 * btp_regs.h : Bariloche-TPG register map for software
 * ============================================================================= */

#ifndef BTP_REGS_H
#define BTP_REGS_H

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define BTP_ID                  0x00000u
#define BTP_BUILD               0x00004u
#define BTP_LATENCY             0x00008u
#define BTP_STATUS              0x00010u
#define BTP_BANK_SWAP           0x00014u
#define BTP_XING_NUM            0x00018u
#define BTP_ORBIT_LEN           0x00020u
#define BTP_BCR_OFFSET          0x00024u
#define BTP_MASK0               0x00030u
#define BTP_MASK1               0x00034u
#define BTP_LANE_MODE           0x00040u
#define BTP_LANE_CONST0         0x00044u
#define BTP_LANE_CONST1         0x00048u
#define BTP_LANE_CONST2         0x0004Cu
#define BTP_LANE_CONST(l)       (BTP_LANE_CONST0 + 4u * (unsigned)(l))
#define BTP_MISALIGN_COUNT      0x00080u
#define BTP_INPUT_ERR_COUNT     0x00084u
#define BTP_CMD_ERR_COUNT       0x00088u
#define BTP_TMR_ERR_COUNT       0x0008Cu
#define BTP_L1A_COUNT           0x00090u
#define BTP_OVERFLOW_COUNT      0x00094u
#define BTP_READOUT_CFG         0x000C0u
#define BTP_FREEZE_CFG          0x000C4u
#define BTP_FREEZE_CMD          0x000C8u
#define BTP_EVENT_NUM           0x000CCu
#define BTP_RAW_POS             0x000D0u
#define BTP_SPY_POS             0x000D4u
#define BTP_PLAYBACK_CFG        0x000E0u
#define BTP_PLAYBACK_CMD        0x000E4u

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define BTP_ID_VALUE            0x42545047u
#define BTP_BUILD_LARGE         0x04030C40u
#define BTP_BUILD_SMALL         0x02020310u
#define BTP_LATENCY_VALUE       33u
#define BTP_ORBIT_LEN_RESET     3564u
#define BTP_BCR_OFFSET_RESET    0u
#define BTP_MASK_RESET          0xFFFFFFFFu
#define BTP_LANE_MODE_RESET     0u
#define BTP_LANE_CONST_RESET    0u
#define BTP_READOUT_CFG_RESET   0x00000800u
#define BTP_CH_CFG_RESET        0u
#define BTP_COEF_RESET          0u
#define BTP_PLAYBACK_CFG_RESET  0u

/* -----------------------------------------------------------------------------
 * BUILD fields
 * ----------------------------------------------------------------------------- */
#define BTP_BUILD_CHANNELS_SHIFT    0u
#define BTP_BUILD_CHANNELS_MASK     0x000000FFu
#define BTP_BUILD_ENGINES_SHIFT     8u
#define BTP_BUILD_ENGINES_MASK      0x0000FF00u
#define BTP_BUILD_LANES_SHIFT       16u
#define BTP_BUILD_LANES_MASK        0x000F0000u
#define BTP_BUILD_LANE_WIDTH_SHIFT  20u
#define BTP_BUILD_LANE_WIDTH_MASK   0x0FF00000u

/* -----------------------------------------------------------------------------
 * STATUS fields
 * ----------------------------------------------------------------------------- */
#define BTP_STATUS_LOCKED           (1u << 0)
#define BTP_STATUS_RESYNC_PENDING   (1u << 1)
#define BTP_STATUS_BANK             (1u << 2)
#define BTP_STATUS_SWAP_PENDING     (1u << 3)
#define BTP_STATUS_MISALIGNED       (1u << 8)
#define BTP_STATUS_INPUT_ERROR      (1u << 9)
#define BTP_STATUS_CMD_ERROR        (1u << 10)
#define BTP_STATUS_OVERFLOW         (1u << 11)
#define BTP_STATUS_RAW_FROZEN       (1u << 16)
#define BTP_STATUS_SPY_FROZEN       (1u << 17)
#define BTP_STATUS_PLAYBACK         (1u << 18)
#define BTP_STATUS_PLAYBACK_ARMED   (1u << 19)
#define BTP_STATUS_W1C_MASK         0x00000F00u

/* -----------------------------------------------------------------------------
 * Single fields of global registers
 * ----------------------------------------------------------------------------- */
#define BTP_BANK_SWAP_SWAP          (1u << 0)
#define BTP_XING_NUM_MASK           0x00000FFFu
#define BTP_ORBIT_LEN_MASK          0x00000FFFu
#define BTP_BCR_OFFSET_MASK         0x00000FFFu
#define BTP_LANE_MODE_SHIFT(l)      (2u * (unsigned)(l))
#define BTP_LANE_MODE_MASK(l)       (3u << BTP_LANE_MODE_SHIFT(l))
#define BTP_LANE_MODE_FILTERED      0u
#define BTP_LANE_MODE_RAW_ONLY      1u
#define BTP_LANE_MODE_CONSTANT      2u
#define BTP_LANE_MODE_PRBS31        3u

#define BTP_READOUT_LOOKBACK_SHIFT  0u
#define BTP_READOUT_LOOKBACK_MASK   0x000000FFu
#define BTP_READOUT_LOOKBACK_MAX    200u
#define BTP_READOUT_NSAMPLES_SHIFT  8u
#define BTP_READOUT_NSAMPLES_MASK   0x00000F00u
#define BTP_READOUT_NSAMPLES_MIN    2u
#define BTP_READOUT_NSAMPLES_MAX    8u

#define BTP_FREEZE_CFG_RAW          (1u << 0)
#define BTP_FREEZE_CFG_SPY          (1u << 1)
#define BTP_FREEZE_CMD_TRIGGER_RAW  (1u << 0)
#define BTP_FREEZE_CMD_TRIGGER_SPY  (1u << 1)
#define BTP_FREEZE_CMD_UNFREEZE_RAW (1u << 2)
#define BTP_FREEZE_CMD_UNFREEZE_SPY (1u << 3)
#define BTP_EVENT_NUM_MASK          0x0000FFFFu
#define BTP_RAW_POS_POS_SHIFT       0u
#define BTP_RAW_POS_POS_MASK        0x000000FFu
#define BTP_RAW_POS_XING_SHIFT      16u
#define BTP_RAW_POS_XING_MASK       0x0FFF0000u
#define BTP_SPY_POS_POS_SHIFT       0u
#define BTP_SPY_POS_POS_MASK        0x0000007Fu
#define BTP_SPY_POS_XING_SHIFT      16u
#define BTP_SPY_POS_XING_MASK       0x0FFF0000u

#define BTP_PLAYBACK_XINGS_SHIFT    0u
#define BTP_PLAYBACK_XINGS_MASK     0x0000001Fu
#define BTP_PLAYBACK_LOOP           (1u << 8)
#define BTP_PLAYBACK_CMD_ARM        (1u << 0)
#define BTP_PLAYBACK_CMD_START      (1u << 1)
#define BTP_PLAYBACK_CMD_STOP       (1u << 2)

/* -----------------------------------------------------------------------------
 * Channel registers
 * ----------------------------------------------------------------------------- */
#define BTP_CH_CFG(c)               (0x01000u + 4u * (unsigned)(c))
#define BTP_CH_PEDESTAL_SHIFT       0u
#define BTP_CH_PEDESTAL_MASK        0x00000FFFu
#define BTP_CH_PHASE_SEL_SHIFT      12u
#define BTP_CH_PHASE_SEL_MASK       0x00001000u
#define BTP_CH_DELAY_SHIFT          16u
#define BTP_CH_DELAY_MASK           0x00070000u
#define BTP_CH_SCALE_SHIFT          20u
#define BTP_CH_SCALE_MASK           0x00F00000u

#define BTP_COEF(b, c, k)           (0x02000u + 0x800u * (unsigned)(b) + 0x20u * (unsigned)(c) \
                                     + 4u * (unsigned)(k))
#define BTP_COEF_MASK               0x000003FFu
#define BTP_COEF_TAPS               8u

/* -----------------------------------------------------------------------------
 * Memory windows
 * ----------------------------------------------------------------------------- */
#define BTP_LUT(c, w)               (0x40000u + 0x1000u * (unsigned)(c) + 4u * (unsigned)(w))
#define BTP_LUT_WORD(e)             ((unsigned)(e) >> 2)
#define BTP_LUT_SHIFT(e)            (8u * ((unsigned)(e) & 3u))
#define BTP_LUT_MASK                0x000000FFu
#define BTP_LUT_ENTRIES             1024u
#define BTP_LUT_WORDS               256u

#define BTP_TEST_MEM_BASE           0x80000u
#define BTP_TEST_MEM(x, k, w)       (BTP_TEST_MEM_BASE + 0x40u * (8u * (unsigned)(x) + (unsigned)(k)) \
                                     + 4u * (unsigned)(w))
#define BTP_TEST_MEM_XINGS          32u

#define BTP_RAW_HIST(p, k, w)       (0xA0000u + 0x40u * (8u * (unsigned)(p) + (unsigned)(k)) \
                                     + 4u * (unsigned)(w))
#define BTP_RAW_HIST_XINGS          256u
#define BTP_BEAT_WORDS              12u

#define BTP_SPY_HIST(p, c, h)       (0xC0000u + 8u * (64u * (unsigned)(p) + (unsigned)(c)) \
                                     + 4u * (unsigned)(h))
#define BTP_SPY_HIST_XINGS          128u
#define BTP_SPY_OUTPUTS             0u
#define BTP_SPY_ENERGY              1u
#define BTP_SPY_EVEN_SHIFT          0u
#define BTP_SPY_EVEN_MASK           0x0000FFFFu
#define BTP_SPY_ODD_SHIFT           16u
#define BTP_SPY_ODD_MASK            0xFFFF0000u
#define BTP_SPY_ENERGY_MASK         0x000000FFu

#endif
