// ============================================================================
// ahs_cdb_defs.vh : hit buffer widths, fields, offsets and codes
// ============================================================================
// Included inside module bodies. PAIRS and DEPTH are module parameters and
// are not defined here. Frame and CRC constants come from ahs_defs.vh.

// ---------------------------------------------------------------------------
// Time base
// ---------------------------------------------------------------------------
localparam AHS_CDB_TICK_W   = 11;
localparam AHS_CDB_TS_W     = 12;
localparam AHS_CDB_TS_EPOCH = 11;
localparam AHS_CDB_TIME_W   = 17;
localparam AHS_CDB_RING     = 2048;

// ---------------------------------------------------------------------------
// Matrix interface
// ---------------------------------------------------------------------------
localparam AHS_CDB_READ_LATENCY = 2;
localparam AHS_CDB_PAIRS_MAX    = 128;
localparam AHS_CDB_T_COL        = 64;
localparam AHS_CDB_EOC_DEPTH    = 8;

// ---------------------------------------------------------------------------
// Hit word: {column[7:0], row[7:0], timestamp[10:0], tot[4:0]}
// ---------------------------------------------------------------------------
localparam AHS_CDB_HIT_W        = 32;
localparam AHS_CDB_HIT_COL_LSB  = 24;
localparam AHS_CDB_HIT_ROW_LSB  = 16;
localparam AHS_CDB_HIT_TS_LSB   = 5;
localparam AHS_CDB_HIT_TOT_LSB  = 0;
localparam AHS_CDB_HIT_PAIR_LSB = 25;

// ---------------------------------------------------------------------------
// Buffer RAM row: {spare, birth[16:0], hit[31:0]}
// ---------------------------------------------------------------------------
localparam AHS_CDB_ROW_W         = 64;
localparam AHS_CDB_ROW_HIT_LSB   = 0;
localparam AHS_CDB_ROW_BIRTH_LSB = 32;
localparam AHS_CDB_MACRO_ROWS    = 128;
localparam AHS_CDB_HEAD_DELAY    = 3;
localparam AHS_CDB_DEPTH_MAX     = 4096;
localparam AHS_CDB_LEVEL_W       = 13;

// ---------------------------------------------------------------------------
// Output FIFO and framer
// ---------------------------------------------------------------------------
localparam AHS_CDB_OUT_DEPTH   = 32;
localparam AHS_CDB_OUT_LEVEL_W = 6;
localparam AHS_CDB_FLUSH_W     = 13;
localparam AHS_CDB_OUT_FLUSH_W = 6;

// ---------------------------------------------------------------------------
// Settings: widths, ranges and reset values
// ---------------------------------------------------------------------------
localparam AHS_CDB_LATENCY_W        = 9;
localparam AHS_CDB_LATENCY_MIN      = 1;
localparam AHS_CDB_LATENCY_MAX      = 511;
localparam AHS_CDB_LATENCY_RESET    = 400;
localparam AHS_CDB_WINDOW_W         = 6;
localparam AHS_CDB_WINDOW_MIN       = 1;
localparam AHS_CDB_WINDOW_MAX       = 32;
localparam AHS_CDB_WINDOW_RESET     = 4;
localparam AHS_CDB_DECIDE_W         = 10;
localparam AHS_CDB_AGE_W            = 11;
localparam AHS_CDB_AGE_MAX          = 2047;
localparam AHS_CDB_AGE_RESET        = 496;
localparam AHS_CDB_FRAME_MAX_W      = 5;
localparam AHS_CDB_FRAME_MAX_MIN    = 1;
localparam AHS_CDB_FRAME_MAX_MAX    = 16;
localparam AHS_CDB_FRAME_MAX_RESET  = 16;
localparam AHS_CDB_IDLE_FRAME_W     = 16;
localparam AHS_CDB_IDLE_FRAME_RESET = 256;

// ---------------------------------------------------------------------------
// Register offsets
// ---------------------------------------------------------------------------
localparam [11:0] AHS_CDB_REG_ID          = 12'h000;
localparam [11:0] AHS_CDB_REG_BUILD       = 12'h004;
localparam [11:0] AHS_CDB_REG_CTRL        = 12'h008;
localparam [11:0] AHS_CDB_REG_STATUS      = 12'h00C;
localparam [11:0] AHS_CDB_REG_LATENCY     = 12'h010;
localparam [11:0] AHS_CDB_REG_WINDOW      = 12'h014;
localparam [11:0] AHS_CDB_REG_AGE_LIMIT   = 12'h018;
localparam [11:0] AHS_CDB_REG_FRAME_MAX   = 12'h01C;
localparam [11:0] AHS_CDB_REG_IDLE_FRAME  = 12'h020;
localparam [11:0] AHS_CDB_REG_PAIR_ENABLE = 12'h030;
localparam [11:0] AHS_CDB_REG_COUNT       = 12'h040;

localparam [31:0] AHS_CDB_ID_VALUE = 32'h4148_4342;

localparam AHS_CDB_PAIR_WORDS = 4;

// CTRL and STATUS bits
localparam AHS_CDB_CTRL_ENABLE      = 0;
localparam AHS_CDB_CTRL_MODE        = 1;
localparam AHS_CDB_STATUS_ENABLE    = 0;
localparam AHS_CDB_STATUS_IDLE      = 1;
localparam AHS_CDB_STATUS_LEVEL_LSB = 16;

// BUILD fields
localparam AHS_CDB_BUILD_PAIRS_LSB = 0;
localparam AHS_CDB_BUILD_DEPTH_LSB = 8;

// CTRL.MODE values
localparam AHS_CDB_MODE_TRIGGERED   = 1'b0;
localparam AHS_CDB_MODE_TRIGGERLESS = 1'b1;

// ---------------------------------------------------------------------------
// Counters, COUNT[k] at AHS_CDB_REG_COUNT + 4k
// ---------------------------------------------------------------------------
localparam AHS_CDB_COUNT_W               = 32;
localparam AHS_CDB_COUNTERS              = 15;
localparam AHS_CDB_CNT_HITS_READ         = 0;
localparam AHS_CDB_CNT_SENT              = 1;
localparam AHS_CDB_CNT_DISCARDED         = 2;
localparam AHS_CDB_CNT_DISABLED          = 3;
localparam AHS_CDB_CNT_MASKED            = 4;
localparam AHS_CDB_CNT_LATE              = 5;
localparam AHS_CDB_CNT_OLD_EPOCH         = 6;
localparam AHS_CDB_CNT_OVERFLOW          = 7;
localparam AHS_CDB_CNT_FLUSHED           = 8;
localparam AHS_CDB_CNT_EXPIRED           = 9;
localparam AHS_CDB_CNT_EMPTY_READS       = 10;
localparam AHS_CDB_CNT_TRIGGERS          = 11;
localparam AHS_CDB_CNT_TRIGGERS_DISABLED = 12;
localparam AHS_CDB_CNT_FRAMES            = 13;
localparam AHS_CDB_CNT_PEAK_LEVEL        = 14;
