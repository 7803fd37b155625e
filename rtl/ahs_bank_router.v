// ============================================================================
// ahs_bank_router.v : bank arbitration, late recheck and quota
// ============================================================================
// BANK_ID only names the instance, because lanes are mapped at the top, and
// the shared include holds the codes of every unit.
/* verilator lint_off UNUSEDPARAM */
module ahs_bank_router #(
    parameter BANK_ID = 0,
    parameter LANES   = 3,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input wire clk,
    input wire rst_n,

    // extended hits of this bank's links, lane i is link i*BANKS+BANK_ID
    input  wire [   LANES-1:0] in_valid,
    input  wire [LANES*30-1:0] in_seq,
    input  wire [LANES*27-1:0] in_entry,
    output wire [   LANES-1:0] in_ready,

    // sequencer tokens, taken in the cycle tok_valid is high
    input  wire        tok_valid,
    input  wire [ 1:0] tok_kind,
    input  wire [29:0] tok_seq,
    output wire        tok_ready,

    input wire [6:0] cfg_quota,

    // ordered stream to the bucket store
    output wire        st_valid,
    output wire [ 1:0] st_op,
    output wire [29:0] st_seq,
    output wire [26:0] st_entry,
    input  wire        st_ready,

    output wire [LANES-1:0] ev_late,
    output wire [LANES-1:0] ev_quota
);

    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W     = $clog2(BUCKETS);
    localparam COUNT_W     = $clog2(SLOTS) + 1;
    localparam LANE_W      = (LANES > 1) ? $clog2(LANES) : 1;
    localparam ROW_W       = LANES * COUNT_W;
    localparam OUT_W       = AHS_OP_W + AHS_SEQ_W + AHS_ENTRY_W;
    localparam FIFO_ADDR_W = 3;
    localparam FIFO_DEPTH  = 1 << FIFO_ADDR_W;
    localparam USED_W      = FIFO_ADDR_W + 1;
    // verilog_format: on

    integer              i;

    // ------------------------------------------------------------------------
    // Admission credits
    // ------------------------------------------------------------------------
    // An operation holds a credit from admission until it leaves the output
    // FIFO or is dropped, so a stall from the store never reaches back into
    // the pipeline. Hits leave the last credit to tokens, so a write burst
    // under a read does not hold tok_ready low.
    reg                  alive_q;
    reg     [USED_W-1:0] used_q;
    wire                 room_tok;
    wire                 room_hit;
    wire                 take_tok;
    wire                 take_hit;
    wire                 admit;
    wire                 pop;
    wire                 s3_drop;

    assign room_tok  = alive_q && (used_q < FIFO_DEPTH[USED_W-1:0]);
    assign room_hit  = alive_q && (used_q < FIFO_DEPTH[USED_W-1:0] - 1'b1);
    assign take_tok  = tok_valid && room_tok;
    assign tok_ready = room_tok;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q <= 1'b0;
        end else begin
            alive_q <= 1'b1;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            used_q <= {USED_W{1'b0}};
        end else begin
            used_q <= used_q + {{(USED_W - 1) {1'b0}}, admit}
                             - {{(USED_W - 1) {1'b0}}, pop}
                             - {{(USED_W - 1) {1'b0}}, s3_drop};
        end
    end

    // ------------------------------------------------------------------------
    // Round-robin grant
    // ------------------------------------------------------------------------
    reg [     LANE_W-1:0] last_lane_q;
    reg [      LANES-1:0] request_above;
    reg [      LANES-1:0] grant;
    reg [      LANES-1:0] pick;
    reg                   found_any;
    reg [     LANE_W-1:0] grant_lane;
    reg [  AHS_SEQ_W-1:0] grant_seq;
    reg [AHS_ENTRY_W-1:0] grant_entry;

    always @(*) begin
        for (i = 0; i < LANES; i = i + 1) begin
            request_above[i] = in_valid[i] && (i > last_lane_q);
        end

        pick      = (|request_above) ? request_above : in_valid;
        grant     = {LANES{1'b0}};
        found_any = 1'b0;
        for (i = 0; i < LANES; i = i + 1) begin
            if (pick[i] && !found_any) begin
                grant[i]  = 1'b1;
                found_any = 1'b1;
            end
        end

        grant_lane  = {LANE_W{1'b0}};
        grant_seq   = {AHS_SEQ_W{1'b0}};
        grant_entry = {AHS_ENTRY_W{1'b0}};
        for (i = 0; i < LANES; i = i + 1) begin
            if (grant[i]) begin
                grant_lane  = i[LANE_W-1:0];
                grant_seq   = in_seq[i*AHS_SEQ_W+:AHS_SEQ_W];
                grant_entry = in_entry[i*AHS_ENTRY_W+:AHS_ENTRY_W];
            end
        end
    end

    // Tokens take the cycle ahead of any lane
    assign in_ready = (room_hit && !tok_valid) ? grant : {LANES{1'b0}};
    assign take_hit = |(in_valid & in_ready);
    assign admit    = take_tok || take_hit;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            last_lane_q <= {LANE_W{1'b0}};
        end else if (take_hit) begin
            last_lane_q <= grant_lane;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 0 : admitted operation
    // ------------------------------------------------------------------------
    reg                   s0_valid_q;
    reg                   s0_hit_q;
    reg [  AHS_TOK_W-1:0] s0_tok_q;
    reg [  AHS_SEQ_W-1:0] s0_seq_q;
    reg [AHS_ENTRY_W-1:0] s0_entry_q;
    reg [     LANE_W-1:0] s0_lane_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s0_valid_q <= 1'b0;
            s0_hit_q   <= 1'b0;
            s0_tok_q   <= AHS_TOK_CLOSE;
            s0_seq_q   <= {AHS_SEQ_W{1'b0}};
            s0_entry_q <= {AHS_ENTRY_W{1'b0}};
            s0_lane_q  <= {LANE_W{1'b0}};
        end else begin
            s0_valid_q <= admit;
            s0_hit_q   <= !take_tok;
            s0_tok_q   <= tok_kind;
            s0_seq_q   <= take_tok ? tok_seq : grant_seq;
            s0_entry_q <= grant_entry;
            s0_lane_q  <= grant_lane;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 1 : late recheck against the bank's copy of C
    // ------------------------------------------------------------------------
    reg  [  AHS_SEQ_W-1:0] close_copy_q;
    wire [  AHS_SEQ_W-1:0] late_diff;
    wire                   s0_close;
    wire                   s0_load;

    reg                    s1_valid_q;
    reg                    s1_hit_q;
    reg                    s1_late_q;
    reg  [  AHS_TOK_W-1:0] s1_tok_q;
    reg  [  AHS_SEQ_W-1:0] s1_seq_q;
    reg  [AHS_ENTRY_W-1:0] s1_entry_q;
    reg  [     LANE_W-1:0] s1_lane_q;

    assign late_diff = s0_seq_q - close_copy_q;
    assign s0_close  = s0_valid_q && !s0_hit_q && (s0_tok_q == AHS_TOK_CLOSE);
    assign s0_load   = s0_valid_q && !s0_hit_q && (s0_tok_q == AHS_TOK_LOAD);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            close_copy_q <= {AHS_SEQ_W{1'b0}};
        end else if (s0_close) begin
            close_copy_q <= s0_seq_q + 1'b1;
        end else if (s0_load) begin
            close_copy_q <= s0_seq_q;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid_q <= 1'b0;
            s1_hit_q   <= 1'b0;
            s1_late_q  <= 1'b0;
            s1_tok_q   <= AHS_TOK_CLOSE;
            s1_seq_q   <= {AHS_SEQ_W{1'b0}};
            s1_entry_q <= {AHS_ENTRY_W{1'b0}};
            s1_lane_q  <= {LANE_W{1'b0}};
        end else begin
            s1_valid_q <= s0_valid_q;
            s1_hit_q   <= s0_hit_q;
            s1_late_q  <= s0_hit_q && late_diff[AHS_SEQ_W-1];
            s1_tok_q   <= s0_tok_q;
            s1_seq_q   <= s0_seq_q;
            s1_entry_q <= s0_entry_q;
            s1_lane_q  <= s0_lane_q;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2 : quota row read
    // ------------------------------------------------------------------------
    reg  [      ROW_W-1:0] quota_row_q[0:BUCKETS-1];
    wire [    INDEX_W-1:0] s1_index;

    reg                    s2_valid_q;
    reg                    s2_hit_q;
    reg                    s2_late_q;
    reg  [  AHS_TOK_W-1:0] s2_tok_q;
    reg  [  AHS_SEQ_W-1:0] s2_seq_q;
    reg  [AHS_ENTRY_W-1:0] s2_entry_q;
    reg  [     LANE_W-1:0] s2_lane_q;
    reg  [      ROW_W-1:0] s2_row_q;

    assign s1_index = s1_seq_q[INDEX_W-1:0];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s2_valid_q <= 1'b0;
            s2_hit_q   <= 1'b0;
            s2_late_q  <= 1'b0;
            s2_tok_q   <= AHS_TOK_CLOSE;
            s2_seq_q   <= {AHS_SEQ_W{1'b0}};
            s2_entry_q <= {AHS_ENTRY_W{1'b0}};
            s2_lane_q  <= {LANE_W{1'b0}};
            s2_row_q   <= {ROW_W{1'b0}};
        end else begin
            s2_valid_q <= s1_valid_q;
            s2_hit_q   <= s1_hit_q;
            s2_late_q  <= s1_late_q;
            s2_tok_q   <= s1_tok_q;
            s2_seq_q   <= s1_seq_q;
            s2_entry_q <= s1_entry_q;
            s2_lane_q  <= s1_lane_q;
            s2_row_q   <= quota_row_q[s1_index];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3 : quota decision and counter update
    // ------------------------------------------------------------------------
    // The row read in stage 2 misses the update made by the operation one
    // ahead, so that update is kept and forwarded on an index match.
    wire [ INDEX_W-1:0] s2_index;
    reg                 forward_valid_q;
    reg  [ INDEX_W-1:0] forward_index_q;
    reg  [   ROW_W-1:0] forward_row_q;
    wire [   ROW_W-1:0] row_current;
    wire                forward_hit;
    reg  [ COUNT_W-1:0] lane_count;
    reg  [   ROW_W-1:0] row_next;
    wire                quota_full;
    wire                s2_live_hit;
    wire                hit_pass;
    wire                hit_quota;
    wire                hit_late;
    wire                tok_close;
    wire                tok_probe;
    wire                row_write;
    wire                push;
    reg  [AHS_OP_W-1:0] push_op;
    reg  [   LANES-1:0] lane_bit;

    assign s2_index    = s2_seq_q[INDEX_W-1:0];
    assign forward_hit = forward_valid_q && (forward_index_q == s2_index);
    assign row_current = forward_hit ? forward_row_q : s2_row_q;
    assign quota_full  = ({{(8 - COUNT_W) {1'b0}}, lane_count} >= {1'b0, cfg_quota});
    assign s2_live_hit = s2_valid_q && s2_hit_q && !s2_late_q;
    assign hit_pass    = s2_live_hit && !quota_full;
    assign hit_quota   = s2_live_hit && quota_full;
    assign hit_late    = s2_valid_q && s2_hit_q && s2_late_q;
    assign tok_close   = s2_valid_q && !s2_hit_q && (s2_tok_q == AHS_TOK_CLOSE);
    assign tok_probe   = s2_valid_q && !s2_hit_q && (s2_tok_q == AHS_TOK_PROBE);
    assign row_write   = hit_pass || tok_close;
    assign push        = hit_pass || hit_quota || tok_close || tok_probe;
    assign s3_drop     = s2_valid_q && !push;

    always @(*) begin
        lane_count = {COUNT_W{1'b0}};
        lane_bit   = {LANES{1'b0}};
        for (i = 0; i < LANES; i = i + 1) begin
            if (s2_lane_q == i[LANE_W-1:0]) begin
                lane_count  = row_current[i*COUNT_W+:COUNT_W];
                lane_bit[i] = 1'b1;
            end
        end

        row_next = row_current;
        if (tok_close) begin
            row_next = {ROW_W{1'b0}};
        end else begin
            for (i = 0; i < LANES; i = i + 1) begin
                if (lane_bit[i]) begin
                    row_next[i*COUNT_W+:COUNT_W] = lane_count + 1'b1;
                end
            end
        end

        if (tok_close) begin
            push_op = AHS_OP_CLOSE;
        end else if (tok_probe) begin
            push_op = AHS_OP_PROBE;
        end else if (hit_quota) begin
            push_op = AHS_OP_LOST;
        end else begin
            push_op = AHS_OP_HIT;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (i = 0; i < BUCKETS; i = i + 1) begin
                quota_row_q[i] <= {ROW_W{1'b0}};
            end
        end else if (row_write) begin
            quota_row_q[s2_index] <= row_next;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            forward_valid_q <= 1'b0;
            forward_index_q <= {INDEX_W{1'b0}};
            forward_row_q   <= {ROW_W{1'b0}};
        end else begin
            forward_valid_q <= row_write;
            forward_index_q <= s2_index;
            forward_row_q   <= row_next;
        end
    end

    // Drop events
    reg [LANES-1:0] ev_late_q;
    reg [LANES-1:0] ev_quota_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_late_q  <= {LANES{1'b0}};
            ev_quota_q <= {LANES{1'b0}};
        end else begin
            ev_late_q  <= hit_late ? lane_bit : {LANES{1'b0}};
            ev_quota_q <= hit_quota ? lane_bit : {LANES{1'b0}};
        end
    end

    assign ev_late  = ev_late_q;
    assign ev_quota = ev_quota_q;

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    reg  [    OUT_W-1:0] fifo_mem  [0:FIFO_DEPTH-1];
    reg  [FIFO_ADDR_W:0] fifo_wr_q;
    reg  [FIFO_ADDR_W:0] fifo_rd_q;
    wire [    OUT_W-1:0] fifo_head;

    always @(posedge clk) begin
        if (push) begin
            fifo_mem[fifo_wr_q[FIFO_ADDR_W-1:0]] <= {push_op, s2_seq_q, s2_entry_q};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fifo_wr_q <= {(FIFO_ADDR_W + 1) {1'b0}};
            fifo_rd_q <= {(FIFO_ADDR_W + 1) {1'b0}};
        end else begin
            if (push) begin
                fifo_wr_q <= fifo_wr_q + 1'b1;
            end
            if (pop) begin
                fifo_rd_q <= fifo_rd_q + 1'b1;
            end
        end
    end

    assign fifo_head = fifo_mem[fifo_rd_q[FIFO_ADDR_W-1:0]];
    assign st_valid  = (fifo_wr_q != fifo_rd_q);
    assign pop       = st_valid && st_ready;
    assign st_op     = fifo_head[OUT_W-1-:AHS_OP_W];
    assign st_seq    = fifo_head[AHS_ENTRY_W+:AHS_SEQ_W];
    assign st_entry  = fifo_head[AHS_ENTRY_W-1:0];

endmodule
