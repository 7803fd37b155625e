/* ========================================================================== */
/* regs_c.c : register header values as software sees them                   */
/* ========================================================================== */
#include <stdio.h>
#include "ahs_regs.h"

#define SHOW(name) printf("%-22s %u\n", #name, (unsigned)(name))

int main(void)
{
    SHOW(AHS_REG_ID);
    SHOW(AHS_REG_BUILD);
    SHOW(AHS_REG_STATUS);
    SHOW(AHS_REG_LATENESS);
    SHOW(AHS_REG_QUOTA);
    SHOW(AHS_REG_CLOSE_SEQ);
    SHOW(AHS_REG_READ_SEQ);
    SHOW(AHS_REG_RING_FILL);
    SHOW(AHS_REG_EPOCH);
    SHOW(AHS_REG_STAT_CLR_S);
    SHOW(AHS_ID_VALUE);
    SHOW(AHS_REG_LINK_ENABLE);
    SHOW(AHS_REG_LOCK_CFG);
    SHOW(AHS_REG_LOCK_STATE);
    SHOW(AHS_REG_EPOCH_EXPECT);
    SHOW(AHS_REG_EPOCH_SEEN);
    SHOW(AHS_REG_RUN_STATUS);
    SHOW(AHS_REG_TICK);
    SHOW(AHS_REG_OFFSET);
    SHOW(AHS_REG_STAT_CLR_L);
    SHOW(AHS_REG_RANGE_BASE);
    SHOW(AHS_REG_MASK_BASE);
    SHOW(AHS_REG_STAT_BASE);
    SHOW(AHS_STAT_HITS_IN);
    SHOW(AHS_STAT_CODE);
    SHOW(AHS_STAT_CRC);
    SHOW(AHS_STAT_SYNC);
    SHOW(AHS_STAT_FIFO_OVF);
    SHOW(AHS_STAT_JUMP);
    SHOW(AHS_STAT_SYMBOL);
    SHOW(AHS_STAT_LOCK_LOSS);
    SHOW(AHS_STAT_CRC_FRAME);
    SHOW(AHS_STAT_MASKED);
    SHOW(AHS_STAT_RANGE);
    SHOW(AHS_STAT_LATE);
    SHOW(AHS_STAT_EARLY);
    SHOW(AHS_STAT_QUOTA);
    SHOW(AHS_STAT_OVERFLOW);
    SHOW(AHS_STAT_STORED);
    return 0;
}
