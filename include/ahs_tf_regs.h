/* ========================================================================== */
/* ahs_tf_regs.h : track finder register offsets, fields and indices          */
/* ========================================================================== */
#ifndef AHS_TF_REGS_H
#define AHS_TF_REGS_H

/* -------------------------------------------------------------------------- */
/* Register offsets                                                           */
/* -------------------------------------------------------------------------- */
#define AHS_TF_REG_ID                 0x000u
#define AHS_TF_REG_BUILD              0x004u
#define AHS_TF_REG_CTRL               0x008u
#define AHS_TF_REG_STATUS             0x00Cu
#define AHS_TF_REG_WT                 0x010u
#define AHS_TF_REG_WP_IN              0x014u
#define AHS_TF_REG_WZ_IN              0x018u
#define AHS_TF_REG_WP_OUT             0x01Cu
#define AHS_TF_REG_WZ_OUT             0x020u
#define AHS_TF_REG_KAPPA_MAX          0x024u
#define AHS_TF_REG_DZ_MAX             0x028u
#define AHS_TF_REG_CAND_MAX           0x02Cu
#define AHS_TF_REG_WP_PAIR            0x030u
#define AHS_TF_REG_WZ_PAIR            0x034u
#define AHS_TF_REG_RATIO_PHI          0x038u
#define AHS_TF_REG_RATIO_Z            0x03Cu

#define AHS_TF_ID_VALUE               0x41485446u

/* BUILD */
#define AHS_TF_BUILD_LINKS_SHIFT      0u
#define AHS_TF_BUILD_LINKS_MASK       0x0000001Fu
#define AHS_TF_BUILD_H_SHIFT          8u
#define AHS_TF_BUILD_H_MASK           0x00007F00u
#define AHS_TF_BUILD_OUT_DEPTH_SHIFT  16u
#define AHS_TF_BUILD_OUT_DEPTH_MASK   0xFFFF0000u

/* CTRL */
#define AHS_TF_CTRL_ENABLE_SHIFT      0u
#define AHS_TF_CTRL_ENABLE_MASK       0x00000001u
#define AHS_TF_CTRL_CHARGE_SHIFT      1u
#define AHS_TF_CTRL_CHARGE_MASK       0x00000006u

/* CTRL.CHARGE values */
#define AHS_TF_CHARGE_ANY             0u
#define AHS_TF_CHARGE_POS             1u
#define AHS_TF_CHARGE_NEG             2u

/* STATUS */
#define AHS_TF_STATUS_IDLE_SHIFT      0u
#define AHS_TF_STATUS_IDLE_MASK       0x00000001u
#define AHS_TF_STATUS_HELD_SHIFT      1u
#define AHS_TF_STATUS_HELD_MASK       0x00000002u
#define AHS_TF_STATUS_SLOTS_SHIFT     2u
#define AHS_TF_STATUS_SLOTS_MASK      0x000003FCu
#define AHS_TF_STATUS_SLOT_SHIFT(s)   (2u + 2u * (unsigned)(s))
#define AHS_TF_STATUS_SLOT_MASK(s)    (0x3u << AHS_TF_STATUS_SLOT_SHIFT(s))
#define AHS_TF_SLOTS                  4u

/* STATUS slot codes; only FREE has a fixed meaning */
#define AHS_TF_SLOT_FREE              0u
#define AHS_TF_SLOT_LOADING           1u
#define AHS_TF_SLOT_COMPLETE          2u
#define AHS_TF_SLOT_IN_USE            3u

/* WT, in ticks of 8 ns */
#define AHS_TF_WT_SHIFT               0u
#define AHS_TF_WT_MASK                0x00000003u
#define AHS_TF_WT_MAX                 2u
#define AHS_TF_WT_RESET               2u

/* WP_IN, WZ_IN, WP_OUT, WZ_OUT, WP_PAIR, WZ_PAIR */
#define AHS_TF_WINDOW_SHIFT           0u
#define AHS_TF_WINDOW_MASK            0x0000FFFFu
#define AHS_TF_WP_IN_RESET            1400u
#define AHS_TF_WZ_IN_RESET            768u
#define AHS_TF_WP_OUT_RESET           6144u
#define AHS_TF_WZ_OUT_RESET           4096u
#define AHS_TF_WP_PAIR_RESET          1536u
#define AHS_TF_WZ_PAIR_RESET          768u

/* RATIO_PHI, RATIO_Z, unsigned in 2^-12 */
#define AHS_TF_RATIO_SHIFT            0u
#define AHS_TF_RATIO_MASK             0x0000FFFFu
#define AHS_TF_RATIO_FRAC_BITS        12u
#define AHS_TF_RATIO_RESET            0u

/* KAPPA_MAX, DZ_MAX */
#define AHS_TF_KAPPA_MAX_RESET        0x000D0000u
#define AHS_TF_DZ_MAX_RESET           0x00008000u

/* CAND_MAX */
#define AHS_TF_CAND_MAX_SHIFT         0u
#define AHS_TF_CAND_MAX_MASK          0x0000000Fu
#define AHS_TF_CAND_MAX_MIN           1u
#define AHS_TF_CAND_MAX_RESET         15u

/* -------------------------------------------------------------------------- */
/* Counters                                                                   */
/* -------------------------------------------------------------------------- */
#define AHS_TF_REG_COUNT_BASE         0x040u
#define AHS_TF_REG_COUNT(index)       (0x040u + 4u * (unsigned)(index))

#define AHS_TF_CNT_SLICES             0u
#define AHS_TF_CNT_HITS               1u
#define AHS_TF_CNT_FMT_ORDER          2u
#define AHS_TF_CNT_FMT_MARKER         3u
#define AHS_TF_CNT_FMT_COUNT          4u
#define AHS_TF_CNT_FMT_KEEP           5u
#define AHS_TF_CNT_FMT_LAST           6u
#define AHS_TF_CNT_FMT_MATCH          7u
#define AHS_TF_CNT_UNUSED             8u
#define AHS_TF_CNT_DROP_IN            9u
#define AHS_TF_CNT_DROP_MID           10u
#define AHS_TF_CNT_DROP_OUT           11u
#define AHS_TF_CNT_SEEDS              12u
#define AHS_TF_CNT_CANDIDATES         13u
#define AHS_TF_CNT_CAP_DROPS          14u
#define AHS_TF_CNT_REJ_KAPPA          15u
#define AHS_TF_CNT_REJ_DZ             16u
#define AHS_TF_CNT_REJ_CHARGE         17u
#define AHS_TF_CNT_TRACKS             18u
#define AHS_TF_CNT_TAKEN              19u
#define AHS_TF_CNT_CUT_PAIRS          20u

#define AHS_TF_COUNTERS               21u

/* -------------------------------------------------------------------------- */
/* Geometry table                                                             */
/* -------------------------------------------------------------------------- */
#define AHS_TF_MAX_LINKS              16u
#define AHS_TF_REG_GEOM_BASE          0x400u
#define AHS_TF_GEOM_STRIDE            32u
#define AHS_TF_GEOM_WORDS             8u
#define AHS_TF_REG_GEOM(link, word)   (0x400u + 32u * (unsigned)(link) + 4u * (unsigned)(word))

/* geometry entry words */
#define AHS_TF_GEOM_LAYER             0u
#define AHS_TF_GEOM_X0                1u
#define AHS_TF_GEOM_Y0                2u
#define AHS_TF_GEOM_Z0                3u
#define AHS_TF_GEOM_UX                4u
#define AHS_TF_GEOM_UY                5u
#define AHS_TF_GEOM_VZ                6u
#define AHS_TF_GEOM_PHI               7u

/* word LAYER */
#define AHS_TF_GEOM_LAYER_SHIFT       0u
#define AHS_TF_GEOM_LAYER_MASK        0x00000003u
#define AHS_TF_LAYER_UNUSED           0u
#define AHS_TF_LAYER_INNER            1u
#define AHS_TF_LAYER_MIDDLE           2u
#define AHS_TF_LAYER_OUTER            3u

/* words X0 to VZ, signed 16 bits */
#define AHS_TF_GEOM_FIELD_SHIFT       0u
#define AHS_TF_GEOM_FIELD_MASK        0x0000FFFFu

/* word PHI */
#define AHS_TF_GEOM_PHI0_SHIFT        0u
#define AHS_TF_GEOM_PHI0_MASK         0x0000FFFFu
#define AHS_TF_GEOM_DPHI_SHIFT        16u
#define AHS_TF_GEOM_DPHI_MASK         0xFFFF0000u

#endif /* AHS_TF_REGS_H */
