// ============================================================================
// ahs_tf_defs.vh : track finder widths, fields and codes
// ============================================================================
// Included inside module bodies. LINKS, H and OUT_DEPTH are module
// parameters and are not defined here.

// ---------------------------------------------------------------------------
// Streams
// ---------------------------------------------------------------------------
localparam AHS_TF_DATA_W = 256;
localparam AHS_TF_KEEP_W = 32;
localparam AHS_TF_USER_W = 2;
localparam AHS_TF_WORD_W = 32;
localparam AHS_TF_WORDS  = 8;

localparam [1:0] AHS_TF_BEAT_DATA    = 2'd0;
localparam [1:0] AHS_TF_BEAT_HEADER  = 2'd1;
localparam [1:0] AHS_TF_BEAT_TRAILER = 2'd2;

localparam AHS_TF_IN_DEPTH = 16;

// ---------------------------------------------------------------------------
// Input slice fields
// ---------------------------------------------------------------------------
localparam [7:0] AHS_TF_IN_HDR_MARK = 8'hA5;
localparam [7:0] AHS_TF_IN_TRL_MARK = 8'h5A;
localparam       AHS_TF_MARK_LSB    = 24;
localparam       AHS_TF_EPOCH_LSB   = 16;
localparam       AHS_TF_EPOCH_W     = 8;
localparam       AHS_TF_COUNT_W     = 16;
localparam       AHS_TF_BUCKET_W    = 30;
localparam       AHS_TF_SKIP_W      = 32;
localparam       AHS_TF_SEQ_W       = 30;

// ---------------------------------------------------------------------------
// Hit word: {link[3:0], column[7:0], row[7:0], tot[4:0], tick[1:0], 5'b0}
// ---------------------------------------------------------------------------
localparam AHS_TF_LINK_W     = 4;
localparam AHS_TF_PIXEL_W    = 8;
localparam AHS_TF_TICK_W     = 2;
localparam AHS_TF_LINK_LSB   = 28;
localparam AHS_TF_COL_LSB    = 20;
localparam AHS_TF_ROW_LSB    = 12;
localparam AHS_TF_TOT_LSB    = 7;
localparam AHS_TF_TICK_LSB   = 5;
localparam AHS_TF_HIT_KEEP_LSB = 5;

// ---------------------------------------------------------------------------
// Format error kinds, one counter each
// ---------------------------------------------------------------------------
localparam AHS_TF_FMT_KINDS  = 6;
localparam AHS_TF_FMT_ORDER  = 0;
localparam AHS_TF_FMT_MARKER = 1;
localparam AHS_TF_FMT_COUNT  = 2;
localparam AHS_TF_FMT_KEEP   = 3;
localparam AHS_TF_FMT_LAST   = 4;
localparam AHS_TF_FMT_MATCH  = 5;

// ---------------------------------------------------------------------------
// Geometry
// ---------------------------------------------------------------------------
localparam       AHS_TF_COORD_W     = 16;
localparam       AHS_TF_PHI_W       = 16;
localparam       AHS_TF_STEP_FRAC   = 8;
localparam       AHS_TF_LAYER_W     = 2;
localparam [1:0] AHS_TF_LAYER_UNUSED = 2'd0;
localparam [1:0] AHS_TF_LAYER_INNER  = 2'd1;
localparam [1:0] AHS_TF_LAYER_MIDDLE = 2'd2;
localparam [1:0] AHS_TF_LAYER_OUTER  = 2'd3;
localparam       AHS_TF_GEOM_WORDS  = 8;
localparam       AHS_TF_GEOM_STAGES = 2;

// geometry entry words, at 0x400 + 32 x link + 4 x word
localparam [2:0] AHS_TF_GEO_LAYER = 3'd0;
localparam [2:0] AHS_TF_GEO_X0    = 3'd1;
localparam [2:0] AHS_TF_GEO_Y0    = 3'd2;
localparam [2:0] AHS_TF_GEO_Z0    = 3'd3;
localparam [2:0] AHS_TF_GEO_UX    = 3'd4;
localparam [2:0] AHS_TF_GEO_UY    = 3'd5;
localparam [2:0] AHS_TF_GEO_VZ    = 3'd6;
localparam [2:0] AHS_TF_GEO_PHI   = 3'd7;

// ---------------------------------------------------------------------------
// Bucket slots and step queue
// ---------------------------------------------------------------------------
localparam       AHS_TF_SLOTS         = 4;
localparam       AHS_TF_SLOT_W        = 2;
localparam       AHS_TF_QUEUE_DEPTH   = AHS_TF_SLOTS - 1;
localparam [1:0] AHS_TF_SLOT_FREE     = 2'd0;
localparam [1:0] AHS_TF_SLOT_LOADING  = 2'd1;
localparam [1:0] AHS_TF_SLOT_COMPLETE = 2'd2;
localparam [1:0] AHS_TF_SLOT_IN_USE   = 2'd3;

// ---------------------------------------------------------------------------
// Windows, cuts and fit outputs
// ---------------------------------------------------------------------------
localparam       AHS_TF_WT_W       = 2;
localparam       AHS_TF_WIN_W      = 16;
localparam       AHS_TF_CUT_W      = 32;
localparam       AHS_TF_CAND_W     = 4;
localparam       AHS_TF_RATIO_W    = 16;
localparam       AHS_TF_RATIO_FRAC = 12;
localparam       AHS_TF_CHARGE_W   = 2;
localparam [1:0] AHS_TF_CHARGE_ANY = 2'd0;
localparam [1:0] AHS_TF_CHARGE_POS = 2'd1;
localparam [1:0] AHS_TF_CHARGE_NEG = 2'd2;
localparam       AHS_TF_FIT_W      = 32;
localparam       AHS_TF_REJ_CAUSES = 3;
localparam       AHS_TF_REJ_KAPPA  = 0;
localparam       AHS_TF_REJ_DZ     = 1;
localparam       AHS_TF_REJ_CHARGE = 2;

// ---------------------------------------------------------------------------
// Fit input and output kinds
// ---------------------------------------------------------------------------
localparam [1:0] AHS_TF_KIND_TRACK   = 2'd0;
localparam [1:0] AHS_TF_KIND_HEADER  = 2'd1;
localparam [1:0] AHS_TF_KIND_TRAILER = 2'd2;

// ---------------------------------------------------------------------------
// Step record carried by header and trailer markers
// ---------------------------------------------------------------------------
localparam AHS_TF_STEP_W   = 182;
localparam AHS_TF_CNT_W    = 16;
localparam AHS_TF_TAKEN_W  = 7;

// header marker
localparam AHS_TF_SH_EPOCH_LSB    = 0;
localparam AHS_TF_SH_BUCKET_LSB   = 8;
localparam AHS_TF_SH_SKIP_LSB     = 38;
localparam AHS_TF_SH_SEQ_LSB      = 70;
localparam AHS_TF_SH_ADJ_BIT      = 100;
localparam AHS_TF_SH_CHARGE_LSB   = 101;
localparam AHS_TF_SH_KAPPA_LSB    = 103;
localparam AHS_TF_SH_DZ_LSB       = 135;

// trailer marker
localparam AHS_TF_ST_LOST_BIT     = 0;
localparam AHS_TF_ST_TAKEN_IN_LSB = 1;
localparam AHS_TF_ST_TAKEN_MD_LSB = 8;
localparam AHS_TF_ST_TAKEN_OT_LSB = 15;
localparam AHS_TF_ST_DROP_IN_LSB  = 22;
localparam AHS_TF_ST_DROP_MD_LSB  = 38;
localparam AHS_TF_ST_DROP_OT_LSB  = 54;
localparam AHS_TF_ST_UNUSED_LSB   = 70;
localparam AHS_TF_ST_SEEDS_LSB    = 86;
localparam AHS_TF_ST_CANDS_LSB    = 102;
localparam AHS_TF_ST_CAP_LSB      = 118;
localparam AHS_TF_ST_REJ_K_LSB    = 134;
localparam AHS_TF_ST_REJ_DZ_LSB   = 150;
localparam AHS_TF_ST_REJ_Q_LSB    = 166;

// ---------------------------------------------------------------------------
// Output packet
// ---------------------------------------------------------------------------
localparam [7:0] AHS_TF_OUT_HDR_MARK = 8'hB4;
localparam [7:0] AHS_TF_OUT_TRL_MARK = 8'h4B;

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
localparam        AHS_TF_ADDR_W        = 12;
localparam [31:0] AHS_TF_ID_VALUE      = 32'h41485446;
localparam [11:0] AHS_TF_REG_ID        = 12'h000;
localparam [11:0] AHS_TF_REG_BUILD     = 12'h004;
localparam [11:0] AHS_TF_REG_CTRL      = 12'h008;
localparam [11:0] AHS_TF_REG_STATUS    = 12'h00C;
localparam [11:0] AHS_TF_REG_WT        = 12'h010;
localparam [11:0] AHS_TF_REG_WP_IN     = 12'h014;
localparam [11:0] AHS_TF_REG_WZ_IN     = 12'h018;
localparam [11:0] AHS_TF_REG_WP_OUT    = 12'h01C;
localparam [11:0] AHS_TF_REG_WZ_OUT    = 12'h020;
localparam [11:0] AHS_TF_REG_KAPPA_MAX = 12'h024;
localparam [11:0] AHS_TF_REG_DZ_MAX    = 12'h028;
localparam [11:0] AHS_TF_REG_CAND_MAX  = 12'h02C;
localparam [11:0] AHS_TF_REG_WP_PAIR   = 12'h030;
localparam [11:0] AHS_TF_REG_WZ_PAIR   = 12'h034;
localparam [11:0] AHS_TF_REG_RATIO_PHI = 12'h038;
localparam [11:0] AHS_TF_REG_RATIO_Z   = 12'h03C;
localparam [11:0] AHS_TF_REG_COUNTERS  = 12'h040;
localparam        AHS_TF_COUNTERS      = 21;
localparam [11:0] AHS_TF_REG_GEOMETRY  = 12'h400;

// STATUS fields
localparam AHS_TF_STATUS_IDLE_BIT  = 0;
localparam AHS_TF_STATUS_HELD_BIT  = 1;
localparam AHS_TF_STATUS_SLOTS_LSB = 2;
localparam AHS_TF_STATUS_SLOTS_W   = 2 * AHS_TF_SLOTS;

// counter index, at 0x040 + 4 x index
localparam AHS_TF_CNT_SLICES     = 0;
localparam AHS_TF_CNT_HITS       = 1;
localparam AHS_TF_CNT_FMT_ORDER  = 2;
localparam AHS_TF_CNT_FMT_MARKER = 3;
localparam AHS_TF_CNT_FMT_COUNT  = 4;
localparam AHS_TF_CNT_FMT_KEEP   = 5;
localparam AHS_TF_CNT_FMT_LAST   = 6;
localparam AHS_TF_CNT_FMT_MATCH  = 7;
localparam AHS_TF_CNT_UNUSED     = 8;
localparam AHS_TF_CNT_DROP_IN    = 9;
localparam AHS_TF_CNT_DROP_MID   = 10;
localparam AHS_TF_CNT_DROP_OUT   = 11;
localparam AHS_TF_CNT_SEEDS      = 12;
localparam AHS_TF_CNT_CANDS      = 13;
localparam AHS_TF_CNT_CAP        = 14;
localparam AHS_TF_CNT_REJ_KAPPA  = 15;
localparam AHS_TF_CNT_REJ_DZ     = 16;
localparam AHS_TF_CNT_REJ_CHARGE = 17;
localparam AHS_TF_CNT_TRACKS     = 18;
localparam AHS_TF_CNT_TAKEN      = 19;
localparam AHS_TF_CNT_CUT        = 20;

// reset values
localparam [1:0]  AHS_TF_WT_RESET        = 2'd2;
localparam [15:0] AHS_TF_WP_IN_RESET     = 16'd1400;
localparam [15:0] AHS_TF_WZ_IN_RESET     = 16'd768;
localparam [15:0] AHS_TF_WP_OUT_RESET    = 16'd6144;
localparam [15:0] AHS_TF_WZ_OUT_RESET    = 16'd4096;
localparam [31:0] AHS_TF_KAPPA_MAX_RESET = 32'h000D0000;
localparam [31:0] AHS_TF_DZ_MAX_RESET    = 32'h00008000;
localparam [3:0]  AHS_TF_CAND_MAX_RESET  = 4'd15;
localparam [15:0] AHS_TF_WP_PAIR_RESET   = 16'd1536;
localparam [15:0] AHS_TF_WZ_PAIR_RESET   = 16'd768;
localparam [15:0] AHS_TF_RATIO_RESET     = 16'd0;

// ---------------------------------------------------------------------------
// Pair enumerator
// ---------------------------------------------------------------------------
// clocks from the take of a record to the issue of its first item
localparam AHS_TF_NARROW_DEPTH = 9;
localparam AHS_TF_GROUP_DEPTH  = 16;
