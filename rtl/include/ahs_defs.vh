// ============================================================================
// ahs_defs.vh : shared widths, fields and codes
// ============================================================================
// Included inside module bodies. Build-dependent sizes (links, banks,
// buckets, slots) are module parameters and are not defined here.

// ---------------------------------------------------------------------------
// Link bytes and frame format
// ---------------------------------------------------------------------------
localparam [7:0] AHS_K28_5          = 8'hBC;
localparam       AHS_MAX_FRAME_HITS = 16;
localparam       AHS_HIT_COUNT_W    = 5;
localparam       AHS_HDR_EPOCH_BIT  = 7;
localparam [15:0] AHS_CRC_POLY      = 16'h1021;
localparam [15:0] AHS_CRC_INIT      = 16'hFFFF;

// ---------------------------------------------------------------------------
// Raw sensor hit, as carried in a frame (most significant byte first)
// ---------------------------------------------------------------------------
localparam AHS_COL_W    = 8;
localparam AHS_ROW_W    = 8;
localparam AHS_TS_W     = 11;
localparam AHS_TOT_W    = 5;
localparam AHS_RAW_W    = 32;

localparam AHS_RAW_COL_LSB = 24;
localparam AHS_RAW_ROW_LSB = 16;
localparam AHS_RAW_TS_LSB  = 5;
localparam AHS_RAW_TOT_LSB = 0;

// ---------------------------------------------------------------------------
// Link crossing FIFO entry
// ---------------------------------------------------------------------------
// {marker, sub[1:0], payload[31:0]}
// hit:    marker = 0, sub = {1'b0, old_epoch}, payload = raw hit
// marker: marker = 1, sub = command code,      payload = time offset O
localparam AHS_FIFO_W         = 35;
localparam AHS_FIFO_MARK_BIT  = 34;
localparam AHS_FIFO_SUB_MSB   = 33;
localparam AHS_FIFO_SUB_LSB   = 32;
localparam AHS_FIFO_OLD_BIT   = 32;
localparam AHS_FIFO_DEPTH     = 64;

// ---------------------------------------------------------------------------
// Run-control commands
// ---------------------------------------------------------------------------
localparam       AHS_CMD_W         = 2;
localparam [1:0] AHS_CMD_NONE      = 2'd0;
localparam [1:0] AHS_CMD_RUN_START = 2'd1;
localparam [1:0] AHS_CMD_TS_RESET  = 2'd2;
localparam [1:0] AHS_CMD_DRAIN     = 2'd3;

// ---------------------------------------------------------------------------
// Time and sequence numbers
// ---------------------------------------------------------------------------
localparam AHS_TIME_W    = 32;
localparam AHS_SEQ_W     = 30;
localparam AHS_MARGIN    = 16;
localparam AHS_LATE_W    = 10;
localparam AHS_LATE_MAX  = 750;
localparam AHS_EPOCH_W   = 8;

// ---------------------------------------------------------------------------
// Stored and output hit word
// ---------------------------------------------------------------------------
// Output word: {link[3:0], column[7:0], row[7:0], tot[4:0], fine[1:0], 5'b0}
// The stored entry is the upper 27 bits of it.
localparam AHS_LINK_W      = 4;
localparam AHS_FINE_W      = 2;
localparam AHS_ENTRY_W     = 27;
localparam AHS_HIT_WORD_W  = 32;
localparam AHS_WORD_LINK_LSB = 28;
localparam AHS_WORD_COL_LSB  = 20;
localparam AHS_WORD_ROW_LSB  = 12;
localparam AHS_WORD_TOT_LSB  = 7;
localparam AHS_WORD_FINE_LSB = 5;

// ---------------------------------------------------------------------------
// Output stream
// ---------------------------------------------------------------------------
localparam       AHS_AXIS_W       = 256;
localparam       AHS_AXIS_KEEP_W  = 32;
localparam       AHS_BEAT_HITS    = 8;
localparam       AHS_TUSER_W      = 2;
localparam [1:0] AHS_BEAT_DATA    = 2'd0;
localparam [1:0] AHS_BEAT_HEADER  = 2'd1;
localparam [1:0] AHS_BEAT_TRAILER = 2'd2;
localparam [7:0] AHS_HEADER_MAGIC  = 8'hA5;
localparam [7:0] AHS_TRAILER_MAGIC = 8'h5A;

// ---------------------------------------------------------------------------
// Router to store operations
// ---------------------------------------------------------------------------
localparam       AHS_OP_W     = 2;
localparam [1:0] AHS_OP_HIT   = 2'd0;
localparam [1:0] AHS_OP_LOST  = 2'd1;
localparam [1:0] AHS_OP_CLOSE = 2'd2;
localparam [1:0] AHS_OP_PROBE = 2'd3;

// Sequencer to router tokens
localparam       AHS_TOK_W     = 2;
localparam [1:0] AHS_TOK_CLOSE = 2'd0;
localparam [1:0] AHS_TOK_LOAD  = 2'd1;
localparam [1:0] AHS_TOK_PROBE = 2'd2;

// ---------------------------------------------------------------------------
// Frame outcome codes (link receiver statistics)
// ---------------------------------------------------------------------------
localparam       AHS_FRAME_W        = 3;
localparam [2:0] AHS_FRAME_GOOD     = 3'd0;
localparam [2:0] AHS_FRAME_CODE     = 3'd1;
localparam [2:0] AHS_FRAME_CRC      = 3'd2;
localparam [2:0] AHS_FRAME_SYNC     = 3'd3;
localparam [2:0] AHS_FRAME_FIFO_OVF = 3'd4;

// ---------------------------------------------------------------------------
// Lock states
// ---------------------------------------------------------------------------
localparam       AHS_LOCK_W      = 2;
localparam [1:0] AHS_LOCK_HUNT   = 2'd0;
localparam [1:0] AHS_LOCK_VERIFY = 2'd1;
localparam [1:0] AHS_LOCK_LOCKED = 2'd2;

// ---------------------------------------------------------------------------
// Statistics counter index within a link's block
// ---------------------------------------------------------------------------
localparam       AHS_STAT_W         = 4;
localparam [3:0] AHS_STAT_HITS_IN   = 4'd0;
localparam [3:0] AHS_STAT_CODE      = 4'd1;
localparam [3:0] AHS_STAT_CRC       = 4'd2;
localparam [3:0] AHS_STAT_SYNC      = 4'd3;
localparam [3:0] AHS_STAT_FIFO_OVF  = 4'd4;
localparam [3:0] AHS_STAT_JUMP      = 4'd5;
localparam [3:0] AHS_STAT_SYMBOL    = 4'd6;
localparam [3:0] AHS_STAT_LOCK_LOSS = 4'd7;
localparam [3:0] AHS_STAT_CRC_FRAME = 4'd8;
localparam [3:0] AHS_STAT_MASKED    = 4'd9;
localparam [3:0] AHS_STAT_RANGE     = 4'd10;
localparam [3:0] AHS_STAT_LATE      = 4'd11;
localparam [3:0] AHS_STAT_EARLY     = 4'd12;
localparam [3:0] AHS_STAT_QUOTA     = 4'd13;
localparam [3:0] AHS_STAT_OVERFLOW  = 4'd14;
localparam [3:0] AHS_STAT_STORED    = 4'd15;
