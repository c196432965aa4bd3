/* =============================================================================
 * eru_regs.h : Erubescite-MLSE register offsets and fields
 * =============================================================================
 */

#ifndef ERU_REGS_H
#define ERU_REGS_H

#include <stdint.h>

/* =============================================================================
 * Build sizes, shipped build
 * =============================================================================
 */

#define ERU_PATTERNS                       64u
#define ERU_L_MIN                          2u
#define ERU_L_MAX                          5u
#define ERU_PAM4_L_MIN                     1u
#define ERU_PAM4_L_MAX                     2u
#define ERU_EPOCH_MODULUS                  16u
#define ERU_PROFILES                       64u

/* =============================================================================
 * Register offsets
 * =============================================================================
 */

#define ERU_ID_OFFSET                      0x000u
#define ERU_VERSION_OFFSET                 0x004u
#define ERU_CONFIG_OFFSET                  0x008u
#define ERU_CTRL_OFFSET                    0x010u
#define ERU_STATUS_OFFSET                  0x014u
#define ERU_L_NEXT_OFFSET                  0x018u
#define ERU_IN_CTRL_OFFSET                 0x020u
#define ERU_IN_OFFSET_OFFSET               0x024u
#define ERU_IN_CLIP_OFFSET                 0x028u
#define ERU_STUCK_WORDS_OFFSET             0x02Cu
#define ERU_LOS_HOLDOFF_OFFSET             0x030u
#define ERU_TRAIN_COUNT_OFFSET             0x040u
#define ERU_TRAIN_LOCK_OFFSET              0x044u
#define ERU_TRAIN_TIMEOUT_OFFSET           0x048u
#define ERU_TRAIN_STATUS_OFFSET            0x04Cu
#define ERU_TRACK_CTRL_OFFSET              0x050u
#define ERU_MON_CTRL_OFFSET                0x060u
#define ERU_MON_BITS_LO_OFFSET             0x064u
#define ERU_MON_BITS_HI_OFFSET             0x068u
#define ERU_MON_ERRORS_OFFSET              0x06Cu
#define ERU_MON_LOCK_LOSS_OFFSET           0x070u
#define ERU_MON_QUALITY_OFFSET             0x074u
#define ERU_MON_CLIPPED_OFFSET             0x078u
#define ERU_MON_SATURATED_OFFSET           0x07Cu
#define ERU_MON_SQUELCHED_OFFSET           0x080u
#define ERU_MON_BURSTS_OFFSET              0x084u
#define ERU_MON_LATE_BURSTS_OFFSET         0x088u
#define ERU_IRQ_STATUS_OFFSET              0x090u
#define ERU_IRQ_ENABLE_OFFSET              0x094u
#define ERU_ACTIVE_INFO_OFFSET             0x0A0u
#define ERU_SHADOW_INFO_OFFSET             0x0A4u
#define ERU_BURST_CTRL_OFFSET              0x0B0u
#define ERU_BURST_STATUS_OFFSET            0x0B4u
#define ERU_BURST_FIT_OFFSET               0x0B8u
#define ERU_PROFILE_CMD_OFFSET             0x0C0u
#define ERU_PROFILE_INFO_OFFSET            0x0C4u
#define ERU_PROFILE_LEVEL_OFFSET           0x0C8u
#define ERU_ACTIVE_TABLE_OFFSET            0x400u
#define ERU_SHADOW_TABLE_OFFSET            0x500u

/* Table word of pattern p, for p below ERU_PATTERNS */
#define ERU_ACTIVE_TABLE(p)                (ERU_ACTIVE_TABLE_OFFSET + 4u * (uint32_t)(p))
#define ERU_SHADOW_TABLE(p)                (ERU_SHADOW_TABLE_OFFSET + 4u * (uint32_t)(p))

/* =============================================================================
 * Fixed values
 * =============================================================================
 */

#define ERU_ID_VALUE                       0x4552554Du
#define ERU_VERSION_VALUE                  0x00010002u
#define ERU_VERSION_MAJOR_VALUE            1u
#define ERU_VERSION_MINOR_VALUE            2u

/* =============================================================================
 * Fields
 * =============================================================================
 */

/* VERSION */
#define ERU_VERSION_MINOR_SHIFT            0u
#define ERU_VERSION_MINOR_MASK             0x0000FFFFu
#define ERU_VERSION_MAJOR_SHIFT            16u
#define ERU_VERSION_MAJOR_MASK             0xFFFF0000u

/* CONFIG */
#define ERU_CONFIG_SYMBOLS_SHIFT           0u
#define ERU_CONFIG_SYMBOLS_MASK            0x000000FFu
#define ERU_CONFIG_L_MAX_SHIFT             8u
#define ERU_CONFIG_L_MAX_MASK              0x00000F00u
#define ERU_CONFIG_BLOCKS_SHIFT            12u
#define ERU_CONFIG_BLOCKS_MASK             0x0000F000u
#define ERU_CONFIG_LATENCY_SHIFT           16u
#define ERU_CONFIG_LATENCY_MASK            0x00FF0000u
#define ERU_CONFIG_PAM4_SHIFT              24u
#define ERU_CONFIG_PAM4_MASK               0x01000000u
#define ERU_CONFIG_PROFILES_SHIFT          25u
#define ERU_CONFIG_PROFILES_MASK           0xFE000000u

/* CTRL */
#define ERU_CTRL_ENABLE_SHIFT              0u
#define ERU_CTRL_ENABLE_MASK               0x00000001u
#define ERU_CTRL_TRACK_ENABLE_SHIFT        1u
#define ERU_CTRL_TRACK_ENABLE_MASK         0x00000002u
#define ERU_CTRL_COMMIT_SHIFT              8u
#define ERU_CTRL_COMMIT_MASK               0x00000100u
#define ERU_CTRL_L_CHANGE_SHIFT            9u
#define ERU_CTRL_L_CHANGE_MASK             0x00000200u
#define ERU_CTRL_RETRAIN_SHIFT             10u
#define ERU_CTRL_RETRAIN_MASK              0x00000400u
#define ERU_CTRL_SNAPSHOT_SHIFT            11u
#define ERU_CTRL_SNAPSHOT_MASK             0x00000800u
#define ERU_CTRL_STAGING_CLEAR_SHIFT       12u
#define ERU_CTRL_STAGING_CLEAR_MASK        0x00001000u

/* STATUS */
#define ERU_STATUS_EPOCH_SHIFT             0u
#define ERU_STATUS_EPOCH_MASK              0x0000000Fu
#define ERU_STATUS_L_SHIFT                 4u
#define ERU_STATUS_L_MASK                  0x00000070u
#define ERU_STATUS_MODE_SHIFT              7u
#define ERU_STATUS_MODE_MASK               0x00000080u
#define ERU_STATUS_BUSY_SHIFT              8u
#define ERU_STATUS_BUSY_MASK               0x00000100u
#define ERU_STATUS_PEND_COMMIT_SHIFT       9u
#define ERU_STATUS_PEND_COMMIT_MASK        0x00000200u
#define ERU_STATUS_PEND_L_CHANGE_SHIFT     10u
#define ERU_STATUS_PEND_L_CHANGE_MASK      0x00000400u
#define ERU_STATUS_PEND_LOAD_SHIFT         11u
#define ERU_STATUS_PEND_LOAD_MASK          0x00000800u
#define ERU_STATUS_PEND_TRACK_SHIFT        12u
#define ERU_STATUS_PEND_TRACK_MASK         0x00001000u
#define ERU_STATUS_STAGING_SHIFT           13u
#define ERU_STATUS_STAGING_MASK            0x00002000u
#define ERU_STATUS_STAGING_LOST_SHIFT      14u
#define ERU_STATUS_STAGING_LOST_MASK       0x00004000u
#define ERU_STATUS_ACQUIRED_SHIFT          15u
#define ERU_STATUS_ACQUIRED_MASK           0x00008000u
#define ERU_STATUS_LOS_SHIFT               16u
#define ERU_STATUS_LOS_MASK                0x00010000u
#define ERU_STATUS_STUCK_SHIFT             17u
#define ERU_STATUS_STUCK_MASK              0x00020000u
#define ERU_STATUS_TRAIN_LOCKED_SHIFT      18u
#define ERU_STATUS_TRAIN_LOCKED_MASK       0x00040000u
#define ERU_STATUS_MON_LOCKED_SHIFT        19u
#define ERU_STATUS_MON_LOCKED_MASK         0x00080000u
#define ERU_STATUS_PEND_SWITCH_SHIFT       20u
#define ERU_STATUS_PEND_SWITCH_MASK        0x00100000u
#define ERU_STATUS_PEND_FIT_SHIFT          21u
#define ERU_STATUS_PEND_FIT_MASK           0x00200000u
#define ERU_STATUS_PEND_PROFILE_SHIFT      22u
#define ERU_STATUS_PEND_PROFILE_MASK       0x00400000u

/* L_NEXT, L 2 to 5 in NRZ and 1 to 2 in PAM4 */
#define ERU_L_NEXT_L_SHIFT                 0u
#define ERU_L_NEXT_L_MASK                  0x00000007u
#define ERU_L_NEXT_MODE_SHIFT              8u
#define ERU_L_NEXT_MODE_MASK               0x00000300u
#define ERU_L_NEXT_VALUE(mode, l)                                              \
  (((((uint32_t)(mode)) << ERU_L_NEXT_MODE_SHIFT) & ERU_L_NEXT_MODE_MASK) |    \
   ((((uint32_t)(l)) << ERU_L_NEXT_L_SHIFT) & ERU_L_NEXT_L_MASK))

/* Mode codes of L_NEXT.MODE, STATUS.MODE, the INFO registers and the profiles */
#define ERU_MODE_NRZ                       0u
#define ERU_MODE_PAM4                      1u

/* IN_CTRL */
#define ERU_IN_CTRL_POLARITY_SHIFT         0u
#define ERU_IN_CTRL_POLARITY_MASK          0x00000001u
#define ERU_IN_CTRL_PHASE_SHIFT            1u
#define ERU_IN_CTRL_PHASE_MASK             0x00000002u

/* IN_OFFSET, 7-bit two's complement */
#define ERU_IN_OFFSET_OFFSET_SHIFT         0u
#define ERU_IN_OFFSET_OFFSET_MASK          0x0000007Fu

/* IN_CLIP */
#define ERU_IN_CLIP_CLIP_SHIFT             0u
#define ERU_IN_CLIP_CLIP_MASK              0x0000003Fu

/* STUCK_WORDS, 0 disables */
#define ERU_STUCK_WORDS_WORDS_SHIFT        0u
#define ERU_STUCK_WORDS_WORDS_MASK         0x000000FFu

/* LOS_HOLDOFF, 0 to 64 */
#define ERU_LOS_HOLDOFF_WORDS_SHIFT        0u
#define ERU_LOS_HOLDOFF_WORDS_MASK         0x0000007Fu
#define ERU_LOS_HOLDOFF_MAX                64u

/* TRAIN_COUNT, 1 to 262144 */
#define ERU_TRAIN_COUNT_SYMBOLS_SHIFT      0u
#define ERU_TRAIN_COUNT_SYMBOLS_MASK       0x0007FFFFu
#define ERU_TRAIN_COUNT_MAX                262144u

/* TRAIN_LOCK, CHECK_WORDS 1 to 255 */
#define ERU_TRAIN_LOCK_CHECK_WORDS_SHIFT   0u
#define ERU_TRAIN_LOCK_CHECK_WORDS_MASK    0x000000FFu
#define ERU_TRAIN_LOCK_ERR_MAX_SHIFT       8u
#define ERU_TRAIN_LOCK_ERR_MAX_MASK        0x0000FF00u
#define ERU_TRAIN_LOCK_MIN_ONES_SHIFT      16u
#define ERU_TRAIN_LOCK_MIN_ONES_MASK       0xFFFF0000u

/* TRAIN_TIMEOUT, 1 to 65535 */
#define ERU_TRAIN_TIMEOUT_WORDS_SHIFT      0u
#define ERU_TRAIN_TIMEOUT_WORDS_MASK       0x0000FFFFu

/* TRAIN_STATUS */
#define ERU_TRAIN_STATUS_STATE_SHIFT       0u
#define ERU_TRAIN_STATUS_STATE_MASK        0x00000003u
#define ERU_TRAIN_STATUS_FAILED_SHIFT      4u
#define ERU_TRAIN_STATUS_FAILED_MASK       0x00000010u
#define ERU_TRAIN_STATUS_DONE_SHIFT        5u
#define ERU_TRAIN_STATUS_DONE_MASK         0x00000020u
#define ERU_TRAIN_STATUS_COUNT_SHIFT       12u
#define ERU_TRAIN_STATUS_COUNT_MASK        0x7FFFF000u

#define ERU_TRAIN_STATE_IDLE               0u
#define ERU_TRAIN_STATE_LOCK               1u
#define ERU_TRAIN_STATE_ACCUMULATE         2u
#define ERU_TRAIN_STATE_LOAD               3u

/* TRACK_CTRL, SHIFT 1 to 12, INTERVAL 1 to 65535 */
#define ERU_TRACK_CTRL_SHIFT_SHIFT         0u
#define ERU_TRACK_CTRL_SHIFT_MASK          0x0000000Fu
#define ERU_TRACK_CTRL_INTERVAL_SHIFT      16u
#define ERU_TRACK_CTRL_INTERVAL_MASK       0xFFFF0000u
#define ERU_TRACK_CTRL_SHIFT_RESET         5u
#define ERU_TRACK_CTRL_INTERVAL_RESET      256u

/* MON_CTRL, WINDOW 1 to 65535 */
#define ERU_MON_CTRL_WINDOW_SHIFT          0u
#define ERU_MON_CTRL_WINDOW_MASK           0x0000FFFFu

/* Monitor counters */
#define ERU_MON_BITS_LO_BITS_MASK          0xFFFFFFFFu
#define ERU_MON_BITS_HI_BITS_MASK          0x0000FFFFu
#define ERU_MON_ERRORS_ERRORS_MASK         0xFFFFFFFFu
#define ERU_MON_LOCK_LOSS_LOSSES_MASK      0x0000FFFFu
#define ERU_MON_QUALITY_SUM_MASK           0xFFFFFFFFu
#define ERU_MON_CLIPPED_SAMPLES_MASK       0xFFFFFFFFu
#define ERU_MON_SATURATED_WORDS_MASK       0xFFFFFFFFu
#define ERU_MON_SQUELCHED_WORDS_MASK       0xFFFFFFFFu
#define ERU_MON_BURSTS_BURSTS_MASK         0xFFFFFFFFu
#define ERU_MON_LATE_BURSTS_BURSTS_MASK    0xFFFFFFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define ERU_IRQ_EVENTS_SHIFT               0u
#define ERU_IRQ_EVENTS_MASK                0x00001FFFu

/* ACTIVE_INFO and SHADOW_INFO */
#define ERU_INFO_EPOCH_SHIFT               0u
#define ERU_INFO_EPOCH_MASK                0x0000000Fu
#define ERU_INFO_L_SHIFT                   4u
#define ERU_INFO_L_MASK                    0x00000070u
#define ERU_INFO_MODE_SHIFT                7u
#define ERU_INFO_MODE_MASK                 0x00000080u
#define ERU_INFO_BANK_SHIFT                8u
#define ERU_INFO_BANK_MASK                 0x00000100u
#define ERU_SHADOW_INFO_LOCKED_SHIFT       9u
#define ERU_SHADOW_INFO_LOCKED_MASK        0x00000200u

/* BURST_CTRL, LEVEL_WORDS 4, 8, 16, 32 or 64 */
#define ERU_BURST_CTRL_ENABLE_SHIFT        0u
#define ERU_BURST_CTRL_ENABLE_MASK         0x00000001u
#define ERU_BURST_CTRL_LEVEL_SHIFT         1u
#define ERU_BURST_CTRL_LEVEL_MASK          0x00000002u
#define ERU_BURST_CTRL_SAVE_SHIFT          2u
#define ERU_BURST_CTRL_SAVE_MASK           0x00000004u
#define ERU_BURST_CTRL_LEVEL_WORDS_SHIFT   8u
#define ERU_BURST_CTRL_LEVEL_WORDS_MASK    0x00007F00u
#define ERU_BURST_CTRL_LEVEL_WORDS_MIN     4u
#define ERU_BURST_CTRL_LEVEL_WORDS_MAX     64u
#define ERU_BURST_CTRL_LEVEL_WORDS_RESET   16u

/* BURST_STATUS */
#define ERU_BURST_STATUS_ACTIVE_SHIFT      0u
#define ERU_BURST_STATUS_ACTIVE_MASK       0x0000003Fu
#define ERU_BURST_STATUS_ACTIVE_HELD_SHIFT 6u
#define ERU_BURST_STATUS_ACTIVE_HELD_MASK  0x00000040u
#define ERU_BURST_STATUS_REFINED_SHIFT     7u
#define ERU_BURST_STATUS_REFINED_MASK      0x00000080u
#define ERU_BURST_STATUS_PREFETCH_SHIFT    8u
#define ERU_BURST_STATUS_PREFETCH_MASK     0x00003F00u
#define ERU_BURST_STATUS_PREFETCH_HELD_SHIFT 14u
#define ERU_BURST_STATUS_PREFETCH_HELD_MASK 0x00004000u
#define ERU_BURST_STATUS_PREFETCH_DONE_SHIFT 15u
#define ERU_BURST_STATUS_PREFETCH_DONE_MASK 0x00008000u
#define ERU_BURST_STATUS_QUEUED_SHIFT      16u
#define ERU_BURST_STATUS_QUEUED_MASK       0x00010000u
#define ERU_BURST_STATUS_ANNOUNCED_SHIFT   17u
#define ERU_BURST_STATUS_ANNOUNCED_MASK    0x00020000u
#define ERU_BURST_STATUS_LEVEL_FAIL_SHIFT  18u
#define ERU_BURST_STATUS_LEVEL_FAIL_MASK   0x00040000u
#define ERU_BURST_STATUS_FITTED_SHIFT      19u
#define ERU_BURST_STATUS_FITTED_MASK       0x00080000u
#define ERU_BURST_STATUS_NEXT_SHIFT        24u
#define ERU_BURST_STATUS_NEXT_MASK         0x3F000000u

/* BURST_FIT, GAIN unsigned Q2.8, MEAN signed 9 bits */
#define ERU_BURST_FIT_GAIN_SHIFT           0u
#define ERU_BURST_FIT_GAIN_MASK            0x000003FFu
#define ERU_BURST_FIT_MEAN_SHIFT           16u
#define ERU_BURST_FIT_MEAN_MASK            0x01FF0000u
#define ERU_BURST_FIT_GAIN_ONE             256u

/* PROFILE_CMD, MODE and L for SET as L_NEXT takes them */
#define ERU_PROFILE_CMD_PROFILE_SHIFT      0u
#define ERU_PROFILE_CMD_PROFILE_MASK       0x0000003Fu
#define ERU_PROFILE_CMD_L_SHIFT            8u
#define ERU_PROFILE_CMD_L_MASK             0x00000700u
#define ERU_PROFILE_CMD_MODE_SHIFT         12u
#define ERU_PROFILE_CMD_MODE_MASK          0x00003000u
#define ERU_PROFILE_CMD_OP_SHIFT           16u
#define ERU_PROFILE_CMD_OP_MASK            0x00030000u

#define ERU_PROFILE_OP_NONE                0u
#define ERU_PROFILE_OP_LOAD                1u
#define ERU_PROFILE_OP_SAVE                2u
#define ERU_PROFILE_OP_SET                 3u
#define ERU_PROFILE_CMD_VALUE(op, profile, mode, l)                            \
  (((((uint32_t)(op)) << ERU_PROFILE_CMD_OP_SHIFT) &                           \
    ERU_PROFILE_CMD_OP_MASK) |                                                 \
   ((((uint32_t)(mode)) << ERU_PROFILE_CMD_MODE_SHIFT) &                       \
    ERU_PROFILE_CMD_MODE_MASK) |                                               \
   ((((uint32_t)(l)) << ERU_PROFILE_CMD_L_SHIFT) & ERU_PROFILE_CMD_L_MASK) |   \
   ((((uint32_t)(profile)) << ERU_PROFILE_CMD_PROFILE_SHIFT) &                 \
    ERU_PROFILE_CMD_PROFILE_MASK))

/* PROFILE_INFO, MEAN signed 9 bits */
#define ERU_PROFILE_INFO_VALID_SHIFT       0u
#define ERU_PROFILE_INFO_VALID_MASK        0x00000001u
#define ERU_PROFILE_INFO_MODE_SHIFT        1u
#define ERU_PROFILE_INFO_MODE_MASK         0x00000002u
#define ERU_PROFILE_INFO_L_SHIFT           4u
#define ERU_PROFILE_INFO_L_MASK            0x00000070u
#define ERU_PROFILE_INFO_MEAN_SHIFT        8u
#define ERU_PROFILE_INFO_MEAN_MASK         0x0001FF00u
#define ERU_PROFILE_INFO_DEV_SHIFT         20u
#define ERU_PROFILE_INFO_DEV_MASK          0x1FF00000u

/* PROFILE_LEVEL, MEAN signed 9 bits */
#define ERU_PROFILE_LEVEL_MEAN_SHIFT       0u
#define ERU_PROFILE_LEVEL_MEAN_MASK        0x000001FFu
#define ERU_PROFILE_LEVEL_DEV_SHIFT        16u
#define ERU_PROFILE_LEVEL_DEV_MASK         0x01FF0000u
#define ERU_PROFILE_LEVEL_DEV_RESET        96u

/* Signed 9-bit MEAN fields as int32_t, from the field moved to bit 0 */
#define ERU_SIGNED9(field)                                                     \
  ((int32_t)((field) & 0x1FFu) - (int32_t)(((field) & 0x100u) << 1))

/* Table words, entries are signed Q1.8 and read sign-extended to 16 bits */
#define ERU_TABLE_PHASE0_SHIFT             0u
#define ERU_TABLE_PHASE0_MASK              0x000001FFu
#define ERU_TABLE_PHASE1_SHIFT             16u
#define ERU_TABLE_PHASE1_MASK              0x01FF0000u
#define ERU_TABLE_WORD(phase0, phase1)                                         \
  ((((uint32_t)(phase0)) & ERU_TABLE_PHASE0_MASK) |                            \
   ((((uint32_t)(phase1)) << ERU_TABLE_PHASE1_SHIFT) & ERU_TABLE_PHASE1_MASK))
#define ERU_TABLE_SIGNED16(half)                                               \
  ((int32_t)((half) & 0xFFFFu) - (int32_t)(((half) & 0x8000u) << 1))
#define ERU_TABLE_PHASE0(word)             ERU_TABLE_SIGNED16((uint32_t)(word))
#define ERU_TABLE_PHASE1(word)             ERU_TABLE_SIGNED16((uint32_t)(word) >> 16)

/* =============================================================================
 * Interrupts
 * =============================================================================
 */

#define ERU_IRQ_COMMIT_DONE                (1u << 0)
#define ERU_IRQ_L_CHANGE_DONE              (1u << 1)
#define ERU_IRQ_TRAIN_DONE                 (1u << 2)
#define ERU_IRQ_TRAIN_FAIL                 (1u << 3)
#define ERU_IRQ_LOS                        (1u << 4)
#define ERU_IRQ_STUCK                      (1u << 5)
#define ERU_IRQ_MON_LOCK_LOSS              (1u << 6)
#define ERU_IRQ_STAGING_LOST               (1u << 7)
#define ERU_IRQ_TRACK_COMMIT               (1u << 8)
#define ERU_IRQ_BURST_LATE                 (1u << 9)
#define ERU_IRQ_CANCELLED                  (1u << 10)
#define ERU_IRQ_PROFILE_DONE               (1u << 11)
#define ERU_IRQ_FIT_DONE                   (1u << 12)

#endif /* ERU_REGS_H */
