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
    output wire        ev_expired,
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

    localparam integer LAST_I  = DEPTH - 1;
    localparam integer DEPTH_I = DEPTH;

    localparam [ADDR_W-1:0]  LAST_ROW   = LAST_I[ADDR_W-1:0];
    localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_I[LEVEL_W-1:0];
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Head decision
    // ------------------------------------------------------------------------
    reg               head_valid_q;
    reg  [ HIT_W-1:0] head_hit_q;
    reg  [TIME_W-1:0] head_birth_q;

    wire [TIME_W-1:0] head_age;
    wire              head_expired;
    wire              head_due;
    wire              head_match;
    wire              decide;
    wire              send;
    wire              discard;
    wire              expire;
    wire              head_leaves;

    assign head_age     = now - head_birth_q;
    assign head_expired = head_age > {{(TIME_W - LIMIT_W) {1'b0}}, cfg_age_limit};
    assign head_due     = cfg_mode || (head_age > {{(TIME_W - DECIDE_W) {1'b0}}, cfg_decide_age});
    assign head_match   = cfg_mode || look_bit;

    // No decision in the flush clock, so no hit of the old epoch reaches
    // the output FIFO while it is flushed.
    assign decide       = head_valid_q && !ts_reset_event && (head_expired || head_due);
    assign expire       = decide && head_expired;
    assign send         = decide && !head_expired && head_match;
    assign discard      = decide && !head_expired && !head_match;
    assign head_leaves  = expire || discard || (send && of_room);

    assign look_ts      = head_hit_q[TS_LSB+:TICK_W];
    assign of_valid     = send;
    assign of_hit       = head_hit_q;

    // ------------------------------------------------------------------------
    // Level and full flag
    // ------------------------------------------------------------------------
    reg  [LEVEL_W-1:0] level_q;
    wire [LEVEL_W-1:0] level_after;

    assign level_after = level_q + {{(LEVEL_W - 1) {1'b0}}, wr_valid} - {{(LEVEL_W - 1) {1'b0}}, head_leaves};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            level_q <= {LEVEL_W{1'b0}};
        end else if (ts_reset_event) begin
            level_q <= {LEVEL_W{1'b0}};
        end else begin
            level_q <= level_after;
        end
    end

    // The head leaving in this clock does not make room for the next write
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
    wire               fetch;

    assign ram_write = wr_valid && !ts_reset_event;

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
            if (fetch) begin
                fetch_ptr_q <= (fetch_ptr_q == LAST_ROW) ? {ADDR_W{1'b0}} : fetch_ptr_q + 1'b1;
            end
            stored_q <= stored_q + {{(LEVEL_W - 1) {1'b0}}, ram_write} - {{(LEVEL_W - 1) {1'b0}}, fetch};
        end
    end

    // ------------------------------------------------------------------------
    // Hit RAM
    // ------------------------------------------------------------------------
    wire [ROW_W-1:0] row_in;
    wire [ROW_W-1:0] row_out;

    // The spare bits of the macro row above the birth time are not kept
    assign row_in = {wr_birth, wr_hit};

    ahs_cdb_rf_ram #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_write),
        .wr_addr(wr_ptr_q),
        .wr_data(row_in),
        .rd_en  (fetch),
        .rd_addr(fetch_ptr_q),
        .rd_data(row_out)
    );

    // ------------------------------------------------------------------------
    // Read ahead
    // ------------------------------------------------------------------------
    // The head register and one stage register take the rows in flight. A
    // row leaves the RAM for one cycle only, so a fetch is issued only when
    // a register is sure to be free for it.
    reg              fetch_q;
    reg              stage_valid_q;
    reg  [ROW_W-1:0] stage_row_q;
    wire [      1:0] held_after;
    wire             head_free;

    assign held_after = {1'b0, head_valid_q} + {1'b0, stage_valid_q} + {1'b0, fetch_q} - {1'b0, head_leaves};
    assign fetch = !ts_reset_event && (stored_q != {LEVEL_W{1'b0}}) && (held_after < 2'd2);
    assign head_free = !head_valid_q || head_leaves;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fetch_q       <= 1'b0;
            head_valid_q  <= 1'b0;
            head_hit_q    <= {HIT_W{1'b0}};
            head_birth_q  <= {TIME_W{1'b0}};
            stage_valid_q <= 1'b0;
            stage_row_q   <= {ROW_W{1'b0}};
        end else if (ts_reset_event) begin
            fetch_q       <= 1'b0;
            head_valid_q  <= 1'b0;
            stage_valid_q <= 1'b0;
        end else begin
            fetch_q <= fetch;
            if (head_free) begin
                if (stage_valid_q) begin
                    head_valid_q <= 1'b1;
                    {head_birth_q, head_hit_q} <= stage_row_q;
                    stage_valid_q <= fetch_q;
                    if (fetch_q) begin
                        stage_row_q <= row_out;
                    end
                end else begin
                    head_valid_q <= fetch_q;
                    if (fetch_q) begin
                        {head_birth_q, head_hit_q} <= row_out;
                    end
                end
            end else if (fetch_q) begin
                stage_valid_q <= 1'b1;
                stage_row_q   <= row_out;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    reg               ev_discard_q;
    reg               ev_expired_q;
    reg               ev_flush_q;
    reg [LEVEL_W-1:0] flush_count_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_discard_q  <= 1'b0;
            ev_expired_q  <= 1'b0;
            ev_flush_q    <= 1'b0;
            flush_count_q <= {LEVEL_W{1'b0}};
        end else begin
            ev_discard_q <= discard;
            ev_expired_q <= expire;
            ev_flush_q <= ts_reset_event;
            flush_count_q <= ts_reset_event ? level_q + {{(LEVEL_W - 1) {1'b0}}, wr_valid} : {LEVEL_W{1'b0}};
        end
    end

    assign ev_discard  = ev_discard_q;
    assign ev_expired  = ev_expired_q;
    assign ev_flush    = ev_flush_q;
    assign flush_count = flush_count_q;

endmodule
