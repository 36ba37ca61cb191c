/* ============================================================================
 * sal_demod_regs.h: Salerno-DEMOD register offsets, fields and resets
 * ============================================================================
 */

#ifndef SAL_DEMOD_REGS_H
#define SAL_DEMOD_REGS_H

/* ----------------------------------------------------------------------------
 * Block constants
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_NUM_CHANNELS          16u
#define SAL_DEMOD_CHANNEL_BIT(c)        (1u << (c))
#define SAL_DEMOD_CHANNEL_MASK          0x0000FFFFu
#define SAL_DEMOD_RATE_MIN              1573u
#define SAL_DEMOD_RATE_MAX              25165u
#define SAL_DEMOD_COUNTER_MAX           65535u
#define SAL_DEMOD_SAMPLE_RAM_DEPTH      2048u
#define SAL_DEMOD_PART_SIZE_MIN         16u

/* Access types: RW, RO, W1P (write one to pulse, reads zero), W1C (write one
 * to clear) and RC (cleared by any write). Only writes with all four byte
 * strobes set have an effect.
 */

/* ----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_ID_OFFSET             0x000u  /* RO */
#define SAL_DEMOD_ID_RESET              0x5A1D0100u

#define SAL_DEMOD_ENABLE_OFFSET         0x004u  /* RW */
#define SAL_DEMOD_ENABLE_RESET          0x00000000u

#define SAL_DEMOD_CHAN_RESET_OFFSET     0x008u  /* W1P */
#define SAL_DEMOD_CHAN_RESET_RESET      0x00000000u

#define SAL_DEMOD_REACQ_OFFSET          0x00Cu  /* W1P */
#define SAL_DEMOD_REACQ_RESET           0x00000000u

#define SAL_DEMOD_COMMIT_OFFSET         0x010u  /* W1P */
#define SAL_DEMOD_COMMIT_RESET          0x00000000u

#define SAL_DEMOD_PENDING_OFFSET        0x014u  /* RO */
#define SAL_DEMOD_PENDING_RESET         0x00000000u

#define SAL_DEMOD_LOCK_OFFSET           0x018u  /* RO */
#define SAL_DEMOD_LOCK_RESET            0x00000000u

#define SAL_DEMOD_BLOCKED_OFFSET        0x01Cu  /* RO */
#define SAL_DEMOD_BLOCKED_RESET         0x00000000u

#define SAL_DEMOD_IRQ_STATUS_OFFSET     0x020u  /* W1C */
#define SAL_DEMOD_IRQ_STATUS_RESET      0x00000000u

#define SAL_DEMOD_IRQ_ENABLE_OFFSET     0x024u  /* RW */
#define SAL_DEMOD_IRQ_ENABLE_RESET      0x00000000u

#define SAL_DEMOD_OVF_FLAGS_OFFSET      0x028u  /* W1C */
#define SAL_DEMOD_OVF_FLAGS_RESET       0x00000000u

#define SAL_DEMOD_ADMIT_ERR_OFFSET      0x02Cu  /* W1C */
#define SAL_DEMOD_ADMIT_ERR_RESET       0x00000000u

#define SAL_DEMOD_PART_ERR_OFFSET       0x030u  /* W1C */
#define SAL_DEMOD_PART_ERR_RESET        0x00000000u

#define SAL_DEMOD_DECLARED_OFFSET       0x034u  /* W1C */
#define SAL_DEMOD_DECLARED_RESET        0x00000000u

#define SAL_DEMOD_RATE_CAP_OFFSET       0x038u  /* RW */
#define SAL_DEMOD_RATE_CAP_RESET        301989u

#define SAL_DEMOD_BLOCK_TIMEOUT_OFFSET  0x03Cu  /* RW */
#define SAL_DEMOD_BLOCK_TIMEOUT_RESET   1024u

#define SAL_DEMOD_AGC_TARGET_OFFSET     0x040u  /* RW, static */
#define SAL_DEMOD_AGC_TARGET_RESET      320000u

#define SAL_DEMOD_LOCK_VAR_OFFSET       0x044u  /* RW, static */
#define SAL_DEMOD_LOCK_VAR_RESET        10240u

#define SAL_DEMOD_UNLOCK_VAR_OFFSET     0x048u  /* RW, static */
#define SAL_DEMOD_UNLOCK_VAR_RESET      49152u

#define SAL_DEMOD_LOCK_PWR_OFFSET       0x04Cu  /* RW, static */
#define SAL_DEMOD_LOCK_PWR_RESET        81920u

#define SAL_DEMOD_UNLOCK_PWR_OFFSET     0x050u  /* RW, static */
#define SAL_DEMOD_UNLOCK_PWR_RESET      524288u

#define SAL_DEMOD_LOCK_MISC_OFFSET      0x054u  /* RW, static */
#define SAL_DEMOD_LOCK_MISC_RESET       0x00004004u

#define SAL_DEMOD_SAT_LIMIT_OFFSET      0x058u  /* RW, static */
#define SAL_DEMOD_SAT_LIMIT_RESET       64u

#define SAL_DEMOD_AGC_FAST_OFFSET       0x05Cu  /* RW, static */
#define SAL_DEMOD_AGC_FAST_RESET        0x000A0100u

#define SAL_DEMOD_EQ_HOLD_OFFSET        0x060u  /* RW, static */
#define SAL_DEMOD_EQ_HOLD_RESET         256u

#define SAL_DEMOD_PLATEAU_OFFSET        0x064u  /* RW, static */
#define SAL_DEMOD_PLATEAU_RESET         0x00043000u

#define SAL_DEMOD_SEARCH_OFFSET         0x068u  /* RW, static */
#define SAL_DEMOD_SEARCH_RESET          0x01000001u

/* ----------------------------------------------------------------------------
 * Global register fields
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_IRQ_OVERFLOW_SHIFT    0u
#define SAL_DEMOD_IRQ_OVERFLOW_MASK     0x00000001u
#define SAL_DEMOD_IRQ_ADMIT_SHIFT       1u
#define SAL_DEMOD_IRQ_ADMIT_MASK        0x00000002u
#define SAL_DEMOD_IRQ_PART_SHIFT        2u
#define SAL_DEMOD_IRQ_PART_MASK         0x00000004u
#define SAL_DEMOD_IRQ_DECLARE_SHIFT     3u
#define SAL_DEMOD_IRQ_DECLARE_MASK      0x00000008u
#define SAL_DEMOD_IRQ_BLOCKED_SHIFT     4u
#define SAL_DEMOD_IRQ_BLOCKED_MASK      0x00000010u
#define SAL_DEMOD_IRQ_STATIC_SHIFT      5u
#define SAL_DEMOD_IRQ_STATIC_MASK       0x00000020u
#define SAL_DEMOD_IRQ_ALL_MASK          0x0000003Fu

#define SAL_DEMOD_RATE_CAP_SHIFT        0u
#define SAL_DEMOD_RATE_CAP_MASK         0x000FFFFFu
#define SAL_DEMOD_BLOCK_TIMEOUT_SHIFT   0u
#define SAL_DEMOD_BLOCK_TIMEOUT_MASK    0x0000FFFFu
#define SAL_DEMOD_AGC_TARGET_SHIFT      0u
#define SAL_DEMOD_AGC_TARGET_MASK       0x00FFFFFFu
#define SAL_DEMOD_LOCK_VAR_SHIFT        0u
#define SAL_DEMOD_LOCK_VAR_MASK         0x00FFFFFFu
#define SAL_DEMOD_UNLOCK_VAR_SHIFT      0u
#define SAL_DEMOD_UNLOCK_VAR_MASK       0x03FFFFFFu
#define SAL_DEMOD_LOCK_PWR_SHIFT        0u
#define SAL_DEMOD_LOCK_PWR_MASK         0x0FFFFFFFu
#define SAL_DEMOD_UNLOCK_PWR_SHIFT      0u
#define SAL_DEMOD_UNLOCK_PWR_MASK       0x3FFFFFFFu
#define SAL_DEMOD_PLATEAU_SHIFT_SHIFT   0u
#define SAL_DEMOD_PLATEAU_SHIFT_MASK    0x0000000Fu
#define SAL_DEMOD_ACQ_TIMEOUT_SHIFT     8u
#define SAL_DEMOD_ACQ_TIMEOUT_MASK      0x0000FF00u
#define SAL_DEMOD_SAT_LIMIT_SHIFT       0u
#define SAL_DEMOD_SAT_LIMIT_MASK        0x0000FFFFu
#define SAL_DEMOD_AGC_FAST_LEN_SHIFT    0u
#define SAL_DEMOD_AGC_FAST_LEN_MASK     0x00000FFFu
#define SAL_DEMOD_AGC_FAST_SHIFT_SHIFT  16u
#define SAL_DEMOD_AGC_FAST_SHIFT_MASK   0x001F0000u
#define SAL_DEMOD_EQ_HOLD_SHIFT         0u
#define SAL_DEMOD_EQ_HOLD_MASK          0x00000FFFu
#define SAL_DEMOD_PLATEAU_ARM_SHIFT     0u
#define SAL_DEMOD_PLATEAU_ARM_MASK      0x0000FFFFu
#define SAL_DEMOD_PLATEAU_HORIZON_SHIFT 16u
#define SAL_DEMOD_PLATEAU_HORIZON_MASK  0x00070000u
#define SAL_DEMOD_SEARCH_EN_SHIFT       0u
#define SAL_DEMOD_SEARCH_EN_MASK        0x00000001u
#define SAL_DEMOD_SEARCH_RING_SHIFT     1u
#define SAL_DEMOD_SEARCH_RING_MASK      0x00000002u
#define SAL_DEMOD_SEARCH_START_SHIFT    16u
#define SAL_DEMOD_SEARCH_START_MASK     0x03FF0000u

/* ----------------------------------------------------------------------------
 * Channel registers, offsets from SAL_DEMOD_CHAN_BASE(c)
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_CHAN_BASE_OFFSET      0x100u
#define SAL_DEMOD_CHAN_STRIDE           0x040u
#define SAL_DEMOD_CHAN_BASE(c)          (SAL_DEMOD_CHAN_BASE_OFFSET + SAL_DEMOD_CHAN_STRIDE * (c))
#define SAL_DEMOD_CHAN_REG(c, offset)   (SAL_DEMOD_CHAN_BASE(c) + (offset))

#define SAL_DEMOD_CFG0_OFFSET           0x00u  /* RW, shadow */
#define SAL_DEMOD_CFG0_RESET            0x01210000u

#define SAL_DEMOD_CFG1_OFFSET           0x04u  /* RW, shadow */
#define SAL_DEMOD_CFG1_RESET            0x0700100Fu

#define SAL_DEMOD_CFG2_OFFSET           0x08u  /* RW, shadow */
#define SAL_DEMOD_CFG2_RESET            0x07010A04u

#define SAL_DEMOD_ACTIVE0_OFFSET        0x0Cu  /* RO */
#define SAL_DEMOD_ACTIVE0_RESET         SAL_DEMOD_CFG0_RESET

#define SAL_DEMOD_ACTIVE1_OFFSET        0x10u  /* RO */
#define SAL_DEMOD_ACTIVE1_RESET         SAL_DEMOD_CFG1_RESET

#define SAL_DEMOD_ACTIVE2_OFFSET        0x14u  /* RO */
#define SAL_DEMOD_ACTIVE2_RESET         SAL_DEMOD_CFG2_RESET

#define SAL_DEMOD_PART_OFFSET           0x18u  /* RW, static */
#define SAL_DEMOD_PART_RESET(c)         ((128u << 16) | (128u * (c)))

#define SAL_DEMOD_FRONT_OFFSET          0x1Cu  /* RW, static */
#define SAL_DEMOD_FRONT_RESET           0x0010080Eu

#define SAL_DEMOD_CNT_OVERFLOW_OFFSET   0x20u  /* RC */
#define SAL_DEMOD_CNT_OVERFLOW_RESET    0x00000000u

#define SAL_DEMOD_CNT_DISCARD_OFFSET    0x24u  /* RC */
#define SAL_DEMOD_CNT_DISCARD_RESET     0x00000000u

#define SAL_DEMOD_CNT_DROP_OFFSET       0x28u  /* RC */
#define SAL_DEMOD_CNT_DROP_RESET        0x00000000u

#define SAL_DEMOD_CNT_DECLARE_OFFSET    0x2Cu  /* RC */
#define SAL_DEMOD_CNT_DECLARE_RESET     0x00000000u

#define SAL_DEMOD_CNT_SAT_OFFSET        0x30u  /* RC */
#define SAL_DEMOD_CNT_SAT_RESET         0x00000000u

#define SAL_DEMOD_MER_OFFSET            0x34u  /* RO */
#define SAL_DEMOD_MER_RESET             0x00000000u

#define SAL_DEMOD_UPDATE_RATE_OFFSET    0x38u  /* RO */
#define SAL_DEMOD_UPDATE_RATE_RESET     0x00000000u

#define SAL_DEMOD_STATUS_OFFSET         0x3Cu  /* RO */
#define SAL_DEMOD_STATUS_RESET          0x00000000u

/* ----------------------------------------------------------------------------
 * Channel register fields
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_CFG0_RATE_SHIFT       0u
#define SAL_DEMOD_CFG0_RATE_MASK        0x0000FFFFu
#define SAL_DEMOD_CFG0_QAM_SHIFT        16u
#define SAL_DEMOD_CFG0_QAM_MASK         0x00070000u
#define SAL_DEMOD_CFG0_LOOP_MODE_SHIFT  20u
#define SAL_DEMOD_CFG0_LOOP_MODE_MASK   0x00300000u
#define SAL_DEMOD_CFG0_AUTO_REACQ_SHIFT 24u
#define SAL_DEMOD_CFG0_AUTO_REACQ_MASK  0x01000000u

#define SAL_DEMOD_QAM16                 0u
#define SAL_DEMOD_QAM32                 1u
#define SAL_DEMOD_QAM64                 2u
#define SAL_DEMOD_QAM128                3u
#define SAL_DEMOD_QAM256                4u

#define SAL_DEMOD_LOOP_ACQ              0u
#define SAL_DEMOD_LOOP_TRK              1u
#define SAL_DEMOD_LOOP_AUTO             2u
#define SAL_DEMOD_LOOP_AUTO_GAIN1       3u

#define SAL_DEMOD_CFG1_MU_ACQ_SHIFT     0u
#define SAL_DEMOD_CFG1_MU_ACQ_MASK      0x0000001Fu
#define SAL_DEMOD_CFG1_MU_TRK_SHIFT     8u
#define SAL_DEMOD_CFG1_MU_TRK_MASK      0x00001F00u
#define SAL_DEMOD_CFG1_LEAK_SHIFT       16u
#define SAL_DEMOD_CFG1_LEAK_MASK        0x000F0000u
#define SAL_DEMOD_CFG1_REF_TAP_SHIFT    24u
#define SAL_DEMOD_CFG1_REF_TAP_MASK     0x3F000000u

#define SAL_DEMOD_CFG2_LOOP_KP_SHIFT    0u
#define SAL_DEMOD_CFG2_LOOP_KP_MASK     0x0000000Fu
#define SAL_DEMOD_CFG2_LOOP_KI_SHIFT    8u
#define SAL_DEMOD_CFG2_LOOP_KI_MASK     0x00001F00u
#define SAL_DEMOD_CFG2_ACQ_KP_SHIFT     16u
#define SAL_DEMOD_CFG2_ACQ_KP_MASK      0x000F0000u
#define SAL_DEMOD_CFG2_ACQ_KI_SHIFT     24u
#define SAL_DEMOD_CFG2_ACQ_KI_MASK      0x1F000000u

#define SAL_DEMOD_PART_BASE_SHIFT       0u
#define SAL_DEMOD_PART_BASE_MASK        0x000007FFu
#define SAL_DEMOD_PART_SIZE_SHIFT       16u
#define SAL_DEMOD_PART_SIZE_MASK        0x0FFF0000u

#define SAL_DEMOD_FRONT_AGC_SHIFT_SHIFT 0u
#define SAL_DEMOD_FRONT_AGC_SHIFT_MASK  0x0000001Fu
#define SAL_DEMOD_FRONT_TR_KP_SHIFT     8u
#define SAL_DEMOD_FRONT_TR_KP_MASK      0x00001F00u
#define SAL_DEMOD_FRONT_TR_KI_SHIFT     16u
#define SAL_DEMOD_FRONT_TR_KI_MASK      0x001F0000u

#define SAL_DEMOD_COUNTER_SHIFT         0u
#define SAL_DEMOD_COUNTER_MASK          0x0000FFFFu

#define SAL_DEMOD_MER_SHIFT             0u
#define SAL_DEMOD_MER_MASK              0x3FFFFFFFu
#define SAL_DEMOD_UPDATE_RATE_SHIFT     0u
#define SAL_DEMOD_UPDATE_RATE_MASK      0x000003FFu

#define SAL_DEMOD_STATUS_ENABLED_SHIFT  0u
#define SAL_DEMOD_STATUS_ENABLED_MASK   0x00000001u
#define SAL_DEMOD_STATUS_LOCKED_SHIFT   1u
#define SAL_DEMOD_STATUS_LOCKED_MASK    0x00000002u
#define SAL_DEMOD_STATUS_BLOCKED_SHIFT  2u
#define SAL_DEMOD_STATUS_BLOCKED_MASK   0x00000004u
#define SAL_DEMOD_STATUS_PENDING_SHIFT  3u
#define SAL_DEMOD_STATUS_PENDING_MASK   0x00000008u
#define SAL_DEMOD_STATUS_INIT_SHIFT     4u
#define SAL_DEMOD_STATUS_INIT_MASK      0x00000010u
#define SAL_DEMOD_STATUS_TRACKING_SHIFT 5u
#define SAL_DEMOD_STATUS_TRACKING_MASK  0x00000020u

/* ----------------------------------------------------------------------------
 * Symbol counters
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_SYMBOLS_BASE_OFFSET   0x500u
#define SAL_DEMOD_SYMBOLS_STRIDE        0x008u
#define SAL_DEMOD_SYMBOLS_OFFSET(c)     (SAL_DEMOD_SYMBOLS_BASE_OFFSET + SAL_DEMOD_SYMBOLS_STRIDE * (c))
#define SAL_DEMOD_SYMBOLS_RESET         0x00000000u  /* RO */
#define SAL_DEMOD_APPLIED_OFFSET(c)     (SAL_DEMOD_SYMBOLS_OFFSET(c) + 0x004u)
#define SAL_DEMOD_APPLIED_RESET         0x00000000u  /* RO */

/* ----------------------------------------------------------------------------
 * Frequency search seeds
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_SEED_BASE_OFFSET      0x580u
#define SAL_DEMOD_SEED_STRIDE           0x004u
#define SAL_DEMOD_SEED_OFFSET(c)        (SAL_DEMOD_SEED_BASE_OFFSET + SAL_DEMOD_SEED_STRIDE * (c))
#define SAL_DEMOD_SEED_RESET            0x00000000u  /* RO */

#define SAL_DEMOD_SEED_BIN_SHIFT        0u
#define SAL_DEMOD_SEED_BIN_MASK         0x000000FFu  /* signed peak bin */
#define SAL_DEMOD_SEED_SEEDED_SHIFT     8u
#define SAL_DEMOD_SEED_SEEDED_MASK      0x00000100u

/* ----------------------------------------------------------------------------
 * Field access
 * ----------------------------------------------------------------------------
 */
#define SAL_DEMOD_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define SAL_DEMOD_FIELD_SET(value, field, x) \
  (((value) & ~field##_MASK) | (((x) << field##_SHIFT) & field##_MASK))

#endif /* SAL_DEMOD_REGS_H */
