// ============================================================================
// ahs_cdb_buffer.v : hit buffer FIFO and head decision
// ============================================================================
module ahs_cdb_buffer #(
    parameter DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

    // hits from the reader
    input  wire        wr_valid,
    input  wire [31:0] wr_hit,
    input  wire [16:0] wr_birth,
    output wire        buf_full,

    // time and settings
    input wire [16:0] now,
    input wire        cfg_mode,
    input wire [ 9:0] cfg_decide_age,
    input wire [10:0] cfg_age_limit,
    input wire        ts_reset_event,

    // decision ring lookup
    output wire [10:0] look_ts,
    input  wire        look_bit,

    // matched hits to the output FIFO
    output wire        of_valid,
    output wire [31:0] of_hit,
    input  wire        of_room,

    // status and events
    output wire [12:0] level,
    output wire        empty,
    output wire        ev_discard,
    output wire [ 1:0] ev_expired,
    output wire        ev_flush,
    output wire [12:0] flush_count
);

    `include "ahs_cdb_defs.vh"

    // ------------------------------------------------------------------------
    // Widths and row fields
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ADDR_W    = $clog2(DEPTH);
    localparam LEVEL_W   = AHS_CDB_LEVEL_W;
    localparam HIT_W     = AHS_CDB_HIT_W;
    localparam TIME_W    = AHS_CDB_TIME_W;
    localparam TICK_W    = AHS_CDB_TICK_W;
    localparam TS_LSB    = AHS_CDB_HIT_TS_LSB;
    localparam DECIDE_W  = AHS_CDB_DECIDE_W;
    localparam LIMIT_W   = AHS_CDB_AGE_W;
    localparam BIRTH_LSB = AHS_CDB_ROW_BIRTH_LSB;
    localparam ROW_W     = BIRTH_LSB + TIME_W;
    localparam SLOTS     = 4;
    localparam HELD_W    = 3;

    localparam [HELD_W-1:0] SLOTS_FULL = 3'd4;

    localparam integer LAST_I  = DEPTH - 1;
    localparam integer DEPTH_I = DEPTH;

    localparam [ADDR_W-1:0]  LAST_ROW   = LAST_I[ADDR_W-1:0];
    localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_I[LEVEL_W-1:0];
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Head decision
    // ------------------------------------------------------------------------
    // Slot 0 of the row queue is the head and slot 1 the next hit.
    reg  [ ROW_W-1:0] slot_row_q   [0:SLOTS-1];
    reg  [HELD_W-1:0] held_q;

    wire              head_valid;
    wire [ HIT_W-1:0] head_hit;
    wire [TIME_W-1:0] head_birth;
    wire [TIME_W-1:0] head_age;
    wire              head_expired;
    wire              head_due;
    wire              head_match;
    wire              decide;
    wire              send;
    wire              discard;
    wire              expire;
    wire              head_leaves;

    assign head_valid   = (held_q != {HELD_W{1'b0}});
    assign head_hit     = slot_row_q[0][HIT_W-1:0];
    assign head_birth   = slot_row_q[0][BIRTH_LSB+:TIME_W];
    assign head_age     = now - head_birth;
    assign head_expired = head_age > {{(TIME_W - LIMIT_W) {1'b0}}, cfg_age_limit};
    assign head_due     = cfg_mode || (head_age > {{(TIME_W - DECIDE_W) {1'b0}}, cfg_decide_age});
    assign head_match   = cfg_mode || look_bit;

    // No decision in the flush clock, so no hit of the old epoch reaches
    // the output FIFO while it is flushed.
    assign decide       = head_valid && !ts_reset_event && (head_expired || head_due);
    assign expire       = decide && head_expired;
    assign send         = decide && !head_expired && head_match;
    assign discard      = decide && !head_expired && !head_match;
    assign head_leaves  = expire || discard || (send && of_room);

    assign look_ts      = head_hit[TS_LSB+:TICK_W];
    assign of_valid     = send;
    assign of_hit       = head_hit;

    // The next hit leaves with the head only when it has expired, so that
    // expired hits drain faster than the reader writes
    wire              next_valid;
    wire [TIME_W-1:0] next_age;
    wire              next_leaves;
    wire [       1:0] leaving;

    assign next_valid = (held_q > {{(HELD_W - 1) {1'b0}}, 1'b1});
    assign next_age = now - slot_row_q[1][BIRTH_LSB+:TIME_W];
    assign next_leaves = head_leaves && next_valid && (next_age > {{(TIME_W - LIMIT_W) {1'b0}}, cfg_age_limit});
    assign leaving = {1'b0, head_leaves} + {1'b0, next_leaves};

    // ------------------------------------------------------------------------
    // Level and full flag
    // ------------------------------------------------------------------------
    reg  [LEVEL_W-1:0] level_q;
    wire [LEVEL_W-1:0] level_after;

    assign level_after = level_q + {{(LEVEL_W - 1) {1'b0}}, wr_valid} - {{(LEVEL_W - 2) {1'b0}}, leaving};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            level_q <= {LEVEL_W{1'b0}};
        end else if (ts_reset_event) begin
            level_q <= {LEVEL_W{1'b0}};
        end else begin
            level_q <= level_after;
        end
    end

    // The hits leaving in this clock do not make room for the next write
    assign buf_full = (level_q + {{(LEVEL_W - 1) {1'b0}}, wr_valid} == FULL_LEVEL);
    assign level    = level_q;
    assign empty    = (level_q == {LEVEL_W{1'b0}});

    // ------------------------------------------------------------------------
    // RAM pointers
    // ------------------------------------------------------------------------
    // Rows between the fetch and write pointers are written and not yet
    // fetched. A row is free again once its hit has been decided, which
    // the level accounts for.
    reg  [ ADDR_W-1:0] wr_ptr_q;
    reg  [ ADDR_W-1:0] fetch_ptr_q;
    reg  [LEVEL_W-1:0] stored_q;
    wire               ram_write;
    wire [        1:0] fetching;
    wire [ ADDR_W-1:0] fetch_next;
    wire [ ADDR_W-1:0] fetch_after;

    assign ram_write   = wr_valid && !ts_reset_event;
    assign fetch_next  = (fetch_ptr_q == LAST_ROW) ? {ADDR_W{1'b0}} : fetch_ptr_q + 1'b1;
    assign fetch_after = (fetch_next == LAST_ROW) ? {ADDR_W{1'b0}} : fetch_next + 1'b1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ptr_q    <= {ADDR_W{1'b0}};
            fetch_ptr_q <= {ADDR_W{1'b0}};
            stored_q    <= {LEVEL_W{1'b0}};
        end else if (ts_reset_event) begin
            wr_ptr_q <= fetch_ptr_q;
            stored_q <= {LEVEL_W{1'b0}};
        end else begin
            if (ram_write) begin
                wr_ptr_q <= (wr_ptr_q == LAST_ROW) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
            end
            case (fetching)
                2'd1:    fetch_ptr_q <= fetch_next;
                2'd2:    fetch_ptr_q <= fetch_after;
                default: fetch_ptr_q <= fetch_ptr_q;
            endcase
            stored_q <= stored_q + {{(LEVEL_W - 1) {1'b0}}, ram_write} - {{(LEVEL_W - 2) {1'b0}}, fetching};
        end
    end

    // ------------------------------------------------------------------------
    // Hit RAM
    // ------------------------------------------------------------------------
    wire [ROW_W-1:0] row_in;
    wire [ROW_W-1:0] row_first;
    wire [ROW_W-1:0] row_second;

    // The spare bits of the macro row above the birth time are not kept
    assign row_in = {wr_birth, wr_hit};

    ahs_cdb_rf_ram #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk      (clk),
        .wr_en    (ram_write),
        .wr_addr  (wr_ptr_q),
        .wr_data  (row_in),
        .rd_en_a  (fetching != 2'd0),
        .rd_addr_a(fetch_ptr_q),
        .rd_data_a(row_first),
        .rd_en_b  (fetching == 2'd2),
        .rd_addr_b(fetch_next),
        .rd_data_b(row_second)
    );

    // ------------------------------------------------------------------------
    // Read ahead
    // ------------------------------------------------------------------------
    // Up to two rows are fetched per clock into a queue of four slots. A row
    // leaves the RAM for one cycle only, so rows are fetched only while a
    // slot is sure to be free for them.
    reg     [       1:0] arriving_q;
    wire    [HELD_W-1:0] kept;
    wire    [HELD_W-1:0] room;
    reg     [ ROW_W-1:0] slot_next  [0:SLOTS-1];
    reg     [HELD_W-1:0] source;
    integer              slot;

    assign kept = held_q - {1'b0, leaving};
    assign room = SLOTS_FULL - kept - {1'b0, arriving_q};
    assign fetching = ts_reset_event ? 2'd0
        : (room >= 3'd2 && stored_q > {{(LEVEL_W - 1) {1'b0}}, 1'b1}) ? 2'd2
        : (room != 3'd0 && stored_q != {LEVEL_W{1'b0}}) ? 2'd1 : 2'd0;

    // Rows that stay move up past the leaving ones, and arriving rows fill
    // in behind them in fetch order
    always @(*) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            source = slot[HELD_W-1:0] + {1'b0, leaving};
            if (source < held_q) begin
                slot_next[slot] = slot_row_q[source[1:0]];
            end else if (source == held_q && arriving_q != 2'd0) begin
                slot_next[slot] = row_first;
            end else if (source == held_q + 3'd1 && arriving_q == 2'd2) begin
                slot_next[slot] = row_second;
            end else begin
                slot_next[slot] = slot_row_q[slot];
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            arriving_q <= 2'd0;
            held_q     <= {HELD_W{1'b0}};
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                slot_row_q[slot] <= {ROW_W{1'b0}};
            end
        end else if (ts_reset_event) begin
            arriving_q <= 2'd0;
            held_q     <= {HELD_W{1'b0}};
        end else begin
            arriving_q <= fetching;
            held_q     <= kept + {1'b0, arriving_q};
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                slot_row_q[slot] <= slot_next[slot];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    reg               ev_discard_q;
    reg [        1:0] ev_expired_q;
    reg               ev_flush_q;
    reg [LEVEL_W-1:0] flush_count_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_discard_q  <= 1'b0;
            ev_expired_q  <= 2'd0;
            ev_flush_q    <= 1'b0;
            flush_count_q <= {LEVEL_W{1'b0}};
        end else begin
            ev_discard_q <= discard;
            ev_expired_q <= {1'b0, expire} + {1'b0, next_leaves};
            ev_flush_q <= ts_reset_event;
            flush_count_q <= ts_reset_event ? level_q + {{(LEVEL_W - 1) {1'b0}}, wr_valid} : {LEVEL_W{1'b0}};
        end
    end

    assign ev_discard  = ev_discard_q;
    assign ev_expired  = ev_expired_q;
    assign ev_flush    = ev_flush_q;
    assign flush_count = flush_count_q;

endmodule
