/* ========================================================================== */
/* ahs_cdb_regs.h : hit buffer register offsets and fields                    */
/* ========================================================================== */
#ifndef AHS_CDB_REGS_H
#define AHS_CDB_REGS_H

/* -------------------------------------------------------------------------- */
/* Register offsets                                                           */
/* -------------------------------------------------------------------------- */
#define AHS_CDB_REG_ID                    0x000u
#define AHS_CDB_REG_BUILD                 0x004u
#define AHS_CDB_REG_CTRL                  0x008u
#define AHS_CDB_REG_STATUS                0x00Cu
#define AHS_CDB_REG_LATENCY               0x010u
#define AHS_CDB_REG_WINDOW                0x014u
#define AHS_CDB_REG_AGE_LIMIT             0x018u
#define AHS_CDB_REG_FRAME_MAX             0x01Cu
#define AHS_CDB_REG_IDLE_FRAME            0x020u
#define AHS_CDB_REG_PAIR_ENABLE(word)     (0x030u + 4u * (unsigned)(word))
#define AHS_CDB_PAIR_WORDS                4u

#define AHS_CDB_ID_VALUE                  0x41484342u

/* BUILD */
#define AHS_CDB_BUILD_PAIRS_SHIFT         0u
#define AHS_CDB_BUILD_PAIRS_MASK          0x000000FFu
#define AHS_CDB_BUILD_DEPTH_SHIFT         8u
#define AHS_CDB_BUILD_DEPTH_MASK          0x00FFFF00u

/* CTRL */
#define AHS_CDB_CTRL_ENABLE_SHIFT         0u
#define AHS_CDB_CTRL_ENABLE_MASK          0x00000001u
#define AHS_CDB_CTRL_MODE_SHIFT           1u
#define AHS_CDB_CTRL_MODE_MASK            0x00000002u
#define AHS_CDB_MODE_TRIGGERED            0u
#define AHS_CDB_MODE_TRIGGERLESS          1u

/* STATUS */
#define AHS_CDB_STATUS_ENABLE_SHIFT       0u
#define AHS_CDB_STATUS_ENABLE_MASK        0x00000001u
#define AHS_CDB_STATUS_IDLE_SHIFT         1u
#define AHS_CDB_STATUS_IDLE_MASK          0x00000002u
#define AHS_CDB_STATUS_LEVEL_SHIFT        16u
#define AHS_CDB_STATUS_LEVEL_MASK         0x1FFF0000u

/* LATENCY, WINDOW and AGE_LIMIT in ticks of 8 ns */
#define AHS_CDB_LATENCY_MASK              0x000001FFu
#define AHS_CDB_LATENCY_MIN               1u
#define AHS_CDB_LATENCY_MAX               511u
#define AHS_CDB_LATENCY_RESET             400u
#define AHS_CDB_WINDOW_MASK               0x0000003Fu
#define AHS_CDB_WINDOW_MIN                1u
#define AHS_CDB_WINDOW_MAX                32u
#define AHS_CDB_WINDOW_RESET              4u
#define AHS_CDB_AGE_LIMIT_MASK            0x000007FFu
#define AHS_CDB_AGE_LIMIT_MAX             2047u
#define AHS_CDB_AGE_LIMIT_RESET           496u

/* FRAME_MAX in hits, IDLE_FRAME in clocks */
#define AHS_CDB_FRAME_MAX_MASK            0x0000001Fu
#define AHS_CDB_FRAME_MAX_MIN             1u
#define AHS_CDB_FRAME_MAX_MAX             16u
#define AHS_CDB_FRAME_MAX_RESET           16u
#define AHS_CDB_IDLE_FRAME_MASK           0x0000FFFFu
#define AHS_CDB_IDLE_FRAME_RESET          256u

/* -------------------------------------------------------------------------- */
/* Counters                                                                   */
/* -------------------------------------------------------------------------- */
#define AHS_CDB_REG_COUNT_BASE            0x040u
#define AHS_CDB_REG_COUNT(index)          (0x040u + 4u * (unsigned)(index))

#define AHS_CDB_CNT_HITS_READ             0u
#define AHS_CDB_CNT_SENT                  1u
#define AHS_CDB_CNT_DISCARDED             2u
#define AHS_CDB_CNT_DISABLED              3u
#define AHS_CDB_CNT_MASKED                4u
#define AHS_CDB_CNT_LATE                  5u
#define AHS_CDB_CNT_OLD_EPOCH             6u
#define AHS_CDB_CNT_OVERFLOW              7u
#define AHS_CDB_CNT_FLUSHED               8u
#define AHS_CDB_CNT_EXPIRED               9u
#define AHS_CDB_CNT_EMPTY_READS           10u
#define AHS_CDB_CNT_TRIGGERS              11u
#define AHS_CDB_CNT_TRIGGERS_DISABLED     12u
#define AHS_CDB_CNT_FRAMES                13u
#define AHS_CDB_CNT_PEAK_LEVEL            14u

#define AHS_CDB_COUNTERS                  15u

#endif /* AHS_CDB_REGS_H */
