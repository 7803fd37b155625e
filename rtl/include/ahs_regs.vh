// ============================================================================
// ahs_regs.vh : APB register offsets and fields
// ============================================================================

// ---------------------------------------------------------------------------
// Sort-domain global registers
// ---------------------------------------------------------------------------
localparam [11:0] AHS_REG_ID          = 12'h000;
localparam [11:0] AHS_REG_BUILD       = 12'h004;
localparam [11:0] AHS_REG_STATUS      = 12'h008;
localparam [11:0] AHS_REG_LATENESS    = 12'h00C;
localparam [11:0] AHS_REG_QUOTA       = 12'h010;
localparam [11:0] AHS_REG_CLOSE_SEQ   = 12'h014;
localparam [11:0] AHS_REG_READ_SEQ    = 12'h018;
localparam [11:0] AHS_REG_RING_FILL   = 12'h01C;
localparam [11:0] AHS_REG_EPOCH       = 12'h020;
localparam [11:0] AHS_REG_STAT_CLR_S  = 12'h024;

localparam [31:0] AHS_ID_VALUE        = 32'h4148_5301;

// STATUS bits
localparam AHS_STATUS_RUNNING    = 0;
localparam AHS_STATUS_TIME_VALID = 1;
localparam AHS_STATUS_BARRIER    = 2;
localparam AHS_STATUS_LINK_RESET = 3;
localparam AHS_STATUS_FLUSHING   = 4;

// ---------------------------------------------------------------------------
// Link-domain registers, reached through the bridge
// ---------------------------------------------------------------------------
localparam [11:0] AHS_REG_LINK_ENABLE  = 12'h100;
localparam [11:0] AHS_REG_LOCK_CFG     = 12'h104;
localparam [11:0] AHS_REG_LOCK_STATE   = 12'h108;
localparam [11:0] AHS_REG_EPOCH_EXPECT = 12'h10C;
localparam [11:0] AHS_REG_EPOCH_SEEN   = 12'h110;
localparam [11:0] AHS_REG_RUN_STATUS   = 12'h114;
localparam [11:0] AHS_REG_TICK         = 12'h118;
localparam [11:0] AHS_REG_OFFSET       = 12'h11C;
localparam [11:0] AHS_REG_STAT_CLR_L   = 12'h120;

// LOCK_CFG fields
localparam AHS_LOCK_FRAMES_LSB   = 0;
localparam AHS_UNLOCK_FRAMES_LSB = 4;
localparam AHS_SYM_RUN_LSB       = 8;
localparam [2:0] AHS_LOCK_FRAMES_RST   = 3'd2;
localparam [2:0] AHS_UNLOCK_FRAMES_RST = 3'd3;
localparam [3:0] AHS_SYM_RUN_RST       = 4'd4;

// RUN_STATUS bits
localparam AHS_RUN_ACTIVE  = 0;
localparam AHS_RUN_PENDING = 1;
localparam AHS_RUN_ILLEGAL = 8;

// ---------------------------------------------------------------------------
// Per-link tables
// ---------------------------------------------------------------------------
// Range:      0x200 + 8*link,  +0 column {max, min}, +4 row {max, min}
// Mask:       0x400 + 64*link + 4*entry, {valid, column, row}
// Statistics: 0x800 + 64*link + 4*cause
localparam [11:0] AHS_REG_RANGE_BASE = 12'h200;
localparam [11:0] AHS_REG_MASK_BASE  = 12'h400;
localparam [11:0] AHS_REG_STAT_BASE  = 12'h800;
localparam        AHS_MASK_ENTRIES   = 16;
localparam        AHS_MASK_W         = 17;
localparam        AHS_MASK_VALID_BIT = 16;
