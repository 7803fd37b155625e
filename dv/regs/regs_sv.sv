// ============================================================================
// regs_sv.sv : register values as the testbench sees them
// ============================================================================
module regs_sv;
  `include "ahs_defs.vh"
  `include "ahs_regs.vh"

  initial begin
    $display("%-22s %0d", "AHS_REG_ID", AHS_REG_ID);
    $display("%-22s %0d", "AHS_REG_BUILD", AHS_REG_BUILD);
    $display("%-22s %0d", "AHS_REG_STATUS", AHS_REG_STATUS);
    $display("%-22s %0d", "AHS_REG_LATENESS", AHS_REG_LATENESS);
    $display("%-22s %0d", "AHS_REG_QUOTA", AHS_REG_QUOTA);
    $display("%-22s %0d", "AHS_REG_CLOSE_SEQ", AHS_REG_CLOSE_SEQ);
    $display("%-22s %0d", "AHS_REG_READ_SEQ", AHS_REG_READ_SEQ);
    $display("%-22s %0d", "AHS_REG_RING_FILL", AHS_REG_RING_FILL);
    $display("%-22s %0d", "AHS_REG_EPOCH", AHS_REG_EPOCH);
    $display("%-22s %0d", "AHS_REG_STAT_CLR_S", AHS_REG_STAT_CLR_S);
    $display("%-22s %0d", "AHS_ID_VALUE", AHS_ID_VALUE);
    $display("%-22s %0d", "AHS_REG_LINK_ENABLE", AHS_REG_LINK_ENABLE);
    $display("%-22s %0d", "AHS_REG_LOCK_CFG", AHS_REG_LOCK_CFG);
    $display("%-22s %0d", "AHS_REG_LOCK_STATE", AHS_REG_LOCK_STATE);
    $display("%-22s %0d", "AHS_REG_EPOCH_EXPECT", AHS_REG_EPOCH_EXPECT);
    $display("%-22s %0d", "AHS_REG_EPOCH_SEEN", AHS_REG_EPOCH_SEEN);
    $display("%-22s %0d", "AHS_REG_RUN_STATUS", AHS_REG_RUN_STATUS);
    $display("%-22s %0d", "AHS_REG_TICK", AHS_REG_TICK);
    $display("%-22s %0d", "AHS_REG_OFFSET", AHS_REG_OFFSET);
    $display("%-22s %0d", "AHS_REG_STAT_CLR_L", AHS_REG_STAT_CLR_L);
    $display("%-22s %0d", "AHS_REG_RANGE_BASE", AHS_REG_RANGE_BASE);
    $display("%-22s %0d", "AHS_REG_MASK_BASE", AHS_REG_MASK_BASE);
    $display("%-22s %0d", "AHS_REG_STAT_BASE", AHS_REG_STAT_BASE);
    $display("%-22s %0d", "AHS_STAT_HITS_IN", AHS_STAT_HITS_IN);
    $display("%-22s %0d", "AHS_STAT_CODE", AHS_STAT_CODE);
    $display("%-22s %0d", "AHS_STAT_CRC", AHS_STAT_CRC);
    $display("%-22s %0d", "AHS_STAT_SYNC", AHS_STAT_SYNC);
    $display("%-22s %0d", "AHS_STAT_FIFO_OVF", AHS_STAT_FIFO_OVF);
    $display("%-22s %0d", "AHS_STAT_JUMP", AHS_STAT_JUMP);
    $display("%-22s %0d", "AHS_STAT_SYMBOL", AHS_STAT_SYMBOL);
    $display("%-22s %0d", "AHS_STAT_LOCK_LOSS", AHS_STAT_LOCK_LOSS);
    $display("%-22s %0d", "AHS_STAT_CRC_FRAME", AHS_STAT_CRC_FRAME);
    $display("%-22s %0d", "AHS_STAT_MASKED", AHS_STAT_MASKED);
    $display("%-22s %0d", "AHS_STAT_RANGE", AHS_STAT_RANGE);
    $display("%-22s %0d", "AHS_STAT_LATE", AHS_STAT_LATE);
    $display("%-22s %0d", "AHS_STAT_EARLY", AHS_STAT_EARLY);
    $display("%-22s %0d", "AHS_STAT_QUOTA", AHS_STAT_QUOTA);
    $display("%-22s %0d", "AHS_STAT_OVERFLOW", AHS_STAT_OVERFLOW);
    $display("%-22s %0d", "AHS_STAT_STORED", AHS_STAT_STORED);
    $finish;
  end
endmodule
