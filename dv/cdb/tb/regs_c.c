/* ========================================================================== */
/* regs_c.c : hit buffer register header as software sees it                 */
/* ========================================================================== */
#include <stdio.h>
#include "ahs_cdb_regs.h"

#define SHOW(name, value) printf("%-28s %u\n", name, (unsigned)(value))

int main(void)
{
    static const char *const counters[] = {
        "HITS_READ", "SENT", "DISCARDED", "DISABLED", "MASKED", "LATE", "OLD_EPOCH", "OVERFLOW",
        "FLUSHED", "EXPIRED", "EMPTY_READS", "TRIGGERS", "TRIGGERS_DISABLED", "FRAMES", "PEAK_LEVEL"
    };
    static const unsigned indices[] = {
        AHS_CDB_CNT_HITS_READ, AHS_CDB_CNT_SENT, AHS_CDB_CNT_DISCARDED, AHS_CDB_CNT_DISABLED,
        AHS_CDB_CNT_MASKED, AHS_CDB_CNT_LATE, AHS_CDB_CNT_OLD_EPOCH, AHS_CDB_CNT_OVERFLOW,
        AHS_CDB_CNT_FLUSHED, AHS_CDB_CNT_EXPIRED, AHS_CDB_CNT_EMPTY_READS, AHS_CDB_CNT_TRIGGERS,
        AHS_CDB_CNT_TRIGGERS_DISABLED, AHS_CDB_CNT_FRAMES, AHS_CDB_CNT_PEAK_LEVEL
    };
    char name[64];
    unsigned w;
    unsigned k;

    /* offsets */
    SHOW("ID", AHS_CDB_REG_ID);
    SHOW("BUILD", AHS_CDB_REG_BUILD);
    SHOW("CTRL", AHS_CDB_REG_CTRL);
    SHOW("STATUS", AHS_CDB_REG_STATUS);
    SHOW("LATENCY", AHS_CDB_REG_LATENCY);
    SHOW("WINDOW", AHS_CDB_REG_WINDOW);
    SHOW("AGE_LIMIT", AHS_CDB_REG_AGE_LIMIT);
    SHOW("FRAME_MAX", AHS_CDB_REG_FRAME_MAX);
    SHOW("IDLE_FRAME", AHS_CDB_REG_IDLE_FRAME);
    for (w = 0; w < AHS_CDB_PAIR_WORDS; w++) {
        snprintf(name, sizeof name, "PAIR_ENABLE%u", w);
        SHOW(name, AHS_CDB_REG_PAIR_ENABLE(w));
    }
    SHOW("COUNTERS", AHS_CDB_COUNTERS);
    for (k = 0; k < AHS_CDB_COUNTERS; k++) {
        snprintf(name, sizeof name, "COUNT_%s", counters[k]);
        SHOW(name, AHS_CDB_REG_COUNT(indices[k]));
    }

    /* values and fields */
    SHOW("ID_VALUE", AHS_CDB_ID_VALUE);
    SHOW("CTRL_ENABLE", AHS_CDB_CTRL_ENABLE_MASK);
    SHOW("CTRL_MODE", AHS_CDB_CTRL_MODE_MASK);
    SHOW("MODE_TRIGGERLESS", AHS_CDB_MODE_TRIGGERLESS);
    SHOW("STATUS_ENABLE", AHS_CDB_STATUS_ENABLE_MASK);
    SHOW("STATUS_IDLE", AHS_CDB_STATUS_IDLE_MASK);
    SHOW("STATUS_LEVEL_SHIFT", AHS_CDB_STATUS_LEVEL_SHIFT);
    SHOW("BUILD_DEPTH_SHIFT", AHS_CDB_BUILD_DEPTH_SHIFT);
    SHOW("LATENCY_RESET", AHS_CDB_LATENCY_RESET);
    SHOW("LATENCY_MAX", AHS_CDB_LATENCY_MAX);
    SHOW("WINDOW_RESET", AHS_CDB_WINDOW_RESET);
    SHOW("WINDOW_MAX", AHS_CDB_WINDOW_MAX);
    SHOW("AGE_LIMIT_RESET", AHS_CDB_AGE_LIMIT_RESET);
    SHOW("AGE_LIMIT_MAX", AHS_CDB_AGE_LIMIT_MAX);
    SHOW("FRAME_MAX_RESET", AHS_CDB_FRAME_MAX_RESET);
    SHOW("FRAME_MAX_MAX", AHS_CDB_FRAME_MAX_MAX);
    SHOW("IDLE_FRAME_RESET", AHS_CDB_IDLE_FRAME_RESET);
    SHOW("IDLE_FRAME_MASK", AHS_CDB_IDLE_FRAME_MASK);
    return 0;
}
