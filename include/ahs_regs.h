/* ========================================================================== */
/* ahs_regs.h : APB register offsets, fields and counter indices              */
/* ========================================================================== */
#ifndef AHS_REGS_H
#define AHS_REGS_H

/* -------------------------------------------------------------------------- */
/* Sort-domain global registers                                               */
/* -------------------------------------------------------------------------- */
#define AHS_REG_ID                    0x000u
#define AHS_REG_BUILD                 0x004u
#define AHS_REG_STATUS                0x008u
#define AHS_REG_LATENESS              0x00Cu
#define AHS_REG_QUOTA                 0x010u
#define AHS_REG_CLOSE_SEQ             0x014u
#define AHS_REG_READ_SEQ              0x018u
#define AHS_REG_RING_FILL             0x01Cu
#define AHS_REG_EPOCH                 0x020u
#define AHS_REG_STAT_CLR_S            0x024u

#define AHS_ID_VALUE                  0x41485301u

/* BUILD */
#define AHS_BUILD_LINKS_SHIFT         0u
#define AHS_BUILD_LINKS_MASK          0x0000001Fu
#define AHS_BUILD_BANKS_LOG2_SHIFT    8u
#define AHS_BUILD_BANKS_LOG2_MASK     0x00000300u
#define AHS_BUILD_BUCKETS_LOG2_SHIFT  16u
#define AHS_BUILD_BUCKETS_LOG2_MASK   0x000F0000u
#define AHS_BUILD_SLOTS_LOG2_SHIFT    24u
#define AHS_BUILD_SLOTS_LOG2_MASK     0x0F000000u

/* STATUS */
#define AHS_STATUS_RUNNING_SHIFT      0u
#define AHS_STATUS_RUNNING_MASK       0x00000001u
#define AHS_STATUS_TIME_VALID_SHIFT   1u
#define AHS_STATUS_TIME_VALID_MASK    0x00000002u
#define AHS_STATUS_BARRIER_SHIFT      2u
#define AHS_STATUS_BARRIER_MASK       0x00000004u
#define AHS_STATUS_LINK_RESET_SHIFT   3u
#define AHS_STATUS_LINK_RESET_MASK    0x00000008u
#define AHS_STATUS_FLUSHING_SHIFT     4u
#define AHS_STATUS_FLUSHING_MASK      0x00000010u

/* LATENESS, in ticks of 8 ns */
#define AHS_LATENESS_SHIFT            0u
#define AHS_LATENESS_MASK             0x000003FFu
#define AHS_LATENESS_MAX              750u

/* QUOTA */
#define AHS_QUOTA_SHIFT               0u
#define AHS_QUOTA_MASK                0x0000007Fu

/* CLOSE_SEQ, READ_SEQ */
#define AHS_SEQ_SHIFT                 0u
#define AHS_SEQ_MASK                  0x3FFFFFFFu

/* RING_FILL */
#define AHS_RING_FILL_SHIFT           0u
#define AHS_RING_FILL_MASK            0x000003FFu

/* EPOCH */
#define AHS_EPOCH_SHIFT               0u
#define AHS_EPOCH_MASK                0x000000FFu

/* -------------------------------------------------------------------------- */
/* Link-domain registers                                                      */
/* -------------------------------------------------------------------------- */
#define AHS_REG_LINK_ENABLE           0x100u
#define AHS_REG_LOCK_CFG              0x104u
#define AHS_REG_LOCK_STATE            0x108u
#define AHS_REG_EPOCH_EXPECT          0x10Cu
#define AHS_REG_EPOCH_SEEN            0x110u
#define AHS_REG_RUN_STATUS            0x114u
#define AHS_REG_TICK                  0x118u
#define AHS_REG_OFFSET                0x11Cu
#define AHS_REG_STAT_CLR_L            0x120u

/* LOCK_CFG */
#define AHS_LOCK_FRAMES_SHIFT         0u
#define AHS_LOCK_FRAMES_MASK          0x00000007u
#define AHS_LOCK_FRAMES_RESET         2u
#define AHS_UNLOCK_FRAMES_SHIFT       4u
#define AHS_UNLOCK_FRAMES_MASK        0x00000070u
#define AHS_UNLOCK_FRAMES_RESET       3u
#define AHS_SYM_RUN_SHIFT             8u
#define AHS_SYM_RUN_MASK              0x00000F00u
#define AHS_SYM_RUN_RESET             4u

/* RUN_STATUS */
#define AHS_RUN_ACTIVE_SHIFT          0u
#define AHS_RUN_ACTIVE_MASK           0x00000001u
#define AHS_RUN_PENDING_SHIFT         1u
#define AHS_RUN_PENDING_MASK          0x00000002u
#define AHS_RUN_ILLEGAL_SHIFT         8u
#define AHS_RUN_ILLEGAL_MASK          0x00000100u

/* -------------------------------------------------------------------------- */
/* Per-link tables                                                            */
/* -------------------------------------------------------------------------- */
#define AHS_MAX_LINKS                 16u

/* COL_RANGE and ROW_RANGE */
#define AHS_REG_RANGE_BASE            0x200u
#define AHS_RANGE_STRIDE              8u
#define AHS_REG_COL_RANGE(link)       (0x200u + 8u * (unsigned)(link))
#define AHS_REG_ROW_RANGE(link)       (0x204u + 8u * (unsigned)(link))
#define AHS_RANGE_MIN_SHIFT           0u
#define AHS_RANGE_MIN_MASK            0x000000FFu
#define AHS_RANGE_MAX_SHIFT           8u
#define AHS_RANGE_MAX_MASK            0x0000FF00u

/* MASK */
#define AHS_REG_MASK_BASE             0x400u
#define AHS_MASK_STRIDE               64u
#define AHS_MASK_ENTRIES              16u
#define AHS_REG_MASK(link, entry)     (0x400u + 64u * (unsigned)(link) + 4u * (unsigned)(entry))
#define AHS_MASK_ROW_SHIFT            0u
#define AHS_MASK_ROW_MASK             0x000000FFu
#define AHS_MASK_COL_SHIFT            8u
#define AHS_MASK_COL_MASK             0x0000FF00u
#define AHS_MASK_VALID_SHIFT          16u
#define AHS_MASK_VALID_MASK           0x00010000u

/* STAT */
#define AHS_REG_STAT_BASE             0x800u
#define AHS_STAT_STRIDE               64u
#define AHS_REG_STAT(link, cause)     (0x800u + 64u * (unsigned)(link) + 4u * (unsigned)(cause))

/* -------------------------------------------------------------------------- */
/* Statistics counter indices                                                 */
/* -------------------------------------------------------------------------- */
#define AHS_STAT_HITS_IN              0u
#define AHS_STAT_CODE                 1u
#define AHS_STAT_CRC                  2u
#define AHS_STAT_SYNC                 3u
#define AHS_STAT_FIFO_OVF             4u
#define AHS_STAT_JUMP                 5u
#define AHS_STAT_SYMBOL               6u
#define AHS_STAT_LOCK_LOSS            7u
#define AHS_STAT_CRC_FRAME            8u
#define AHS_STAT_MASKED               9u
#define AHS_STAT_RANGE                10u
#define AHS_STAT_LATE                 11u
#define AHS_STAT_EARLY                12u
#define AHS_STAT_QUOTA                13u
#define AHS_STAT_OVERFLOW             14u
#define AHS_STAT_STORED               15u

#define AHS_STAT_COUNT                16u
#define AHS_STAT_FIRST_SORT           9u

#endif /* AHS_REGS_H */
